[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 24
multiclock off

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFSY_PROOF -I . --top fsy_aligner_props -G ACTIVE_LANES=3 fsy_pkg.sv fsy_align_decide.sv fsy_lane_buffers.sv fsy_aligner.sv fsy_aligner_checks.sv fsy_aligner_props.sv
prep -top fsy_aligner_props
async2sync
prove: chformal -remove fsy_aligner_props/u_dut.u_checks.ReleaseAnchorTaken

[files]
rtl/fsy_assert.svh
rtl/fsy_pkg.sv
rtl/fsy_align_decide.sv
rtl/fsy_lane_buffers.sv
rtl/fsy_aligner.sv
formal/aligner/fsy_aligner_checks.sv
formal/aligner/fsy_aligner_props.sv
