[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS --top fsy_out_fifo_props -G FRAMES=2 -I . fsy_pkg.sv fsy_secded_pkg.sv fsy_secded_enc.sv fsy_secded_dec.sv fsy_sp_ram.sv fsy_gap_queue.sv fsy_fifo_store.sv fsy_out_fifo.sv fsy_out_fifo_order.sv fsy_out_fifo_props.sv
prep -top fsy_out_fifo_props
async2sync

[files]
fsy_assert.svh rtl/fsy_assert.svh
fsy_pkg.sv rtl/fsy_pkg.sv
fsy_secded_pkg.sv rtl/fsy_secded_pkg.sv
fsy_secded_enc.sv rtl/fsy_secded_enc.sv
fsy_secded_dec.sv rtl/fsy_secded_dec.sv
fsy_sp_ram.sv rtl/fsy_sp_ram.sv
fsy_gap_queue.sv rtl/fsy_gap_queue.sv
fsy_fifo_store.sv rtl/fsy_fifo_store.sv
fsy_out_fifo.sv rtl/fsy_out_fifo.sv
fsy_out_fifo_order.sv dv/unit/fifo/fsy_out_fifo_order.sv
fsy_out_fifo_props.sv formal/fsy_out_fifo_props.sv
