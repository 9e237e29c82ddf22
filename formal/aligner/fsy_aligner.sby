[tasks]
prove
anchor
cover

[options]
prove: mode prove
anchor: mode bmc
anchor: depth 40
cover: mode cover
cover: depth 24
multiclock off

[engines]
prove: abc pdr
anchor: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DFSY_PROOF -I . --top fsy_aligner_props -G ACTIVE_LANES=3 fsy_pkg.sv fsy_align_decide.sv fsy_lane_buffers.sv fsy_aligner.sv fsy_aligner_checks.sv fsy_aligner_props.sv
cover: read_slang -DSYNTHESIS -DFSY_PROOF -I . --top fsy_aligner_props -G ACTIVE_LANES=3 -G FIXED_START=1 -G START=16'hFFF0 fsy_pkg.sv fsy_align_decide.sv fsy_lane_buffers.sv fsy_aligner.sv fsy_aligner_checks.sv fsy_aligner_props.sv
anchor: read_slang -DSYNTHESIS -DFSY_PROOF -I . --top fsy_aligner_props -G ACTIVE_LANES=3 -G FIXED_START=1 -G START=16'hFFF0 fsy_pkg.sv fsy_align_decide.sv fsy_lane_buffers.sv fsy_aligner.sv fsy_aligner_checks.sv fsy_aligner_props.sv
prep -top fsy_aligner_props
async2sync
prove: chformal -remove fsy_aligner_props/u_dut.u_checks.ReleaseAnchorTaken
anchor: chformal -assert -remove fsy_aligner_props/u_dut.u_checks.* fsy_aligner_props/u_dut.u_checks.ReleaseAnchorTaken %d

[files]
rtl/fsy_assert.svh
rtl/fsy_pkg.sv
rtl/fsy_align_decide.sv
rtl/fsy_lane_buffers.sv
rtl/fsy_aligner.sv
formal/aligner/fsy_aligner_checks.sv
formal/aligner/fsy_aligner_props.sv
