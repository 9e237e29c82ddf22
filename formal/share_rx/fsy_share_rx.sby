[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 16
multiclock off

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFSY_PROOF -I . --top fsy_share_rx_props fsy_pkg.sv fsy_share_pkg.sv fsy_share_rx.sv fsy_share_rx_checks.sv fsy_share_rx_props.sv
prep -top fsy_share_rx_props
async2sync

[files]
rtl/fsy_assert.svh
rtl/fsy_pkg.sv
rtl/fsy_share_pkg.sv
rtl/fsy_share_rx.sv
formal/share_rx/fsy_share_rx_checks.sv
formal/share_rx/fsy_share_rx_props.sv
