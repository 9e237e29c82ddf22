[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 80
multiclock off

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DFSY_PROOF -I . --top fsy_calo_rx_props fsy_pkg.sv fsy_crc32_64.sv fsy_calo_rx.sv fsy_calo_rx_checks.sv fsy_calo_rx_props.sv
cover: read_slang -DSYNTHESIS -DFSY_PROOF -I . --top fsy_calo_rx_props fsy_pkg.sv fsy_crc32_64.sv fsy_calo_rx.sv fsy_calo_rx_checks.sv fsy_calo_rx_props.sv
bmc: read_slang -DSYNTHESIS -DFSY_PROOF -I . --top fsy_calo_rx_props -G GAP=4 fsy_pkg.sv fsy_crc32_64.sv fsy_calo_rx.sv fsy_calo_rx_checks.sv fsy_calo_rx_props.sv
prep -top fsy_calo_rx_props
flatten
select -set cut w:u_dut.arrive_q w:u_dut.arrive_frame_q w:u_dut.staging_q w:u_dut.bad_q
delete @cut %ci1:+[Q] c:* %i
connect -set u_dut.arrive_q arrive_i
connect -set u_dut.arrive_frame_q arrive_frame_i
connect -set u_dut.staging_q arrive_clusters_i
connect -set u_dut.bad_q bad_i
check -assert
opt_clean
async2sync

[files]
rtl/fsy_assert.svh
rtl/fsy_pkg.sv
rtl/fsy_crc32_64.sv
rtl/fsy_calo_rx.sv
formal/calo_rx/fsy_calo_rx_checks.sv
formal/calo_rx/fsy_calo_rx_props.sv
