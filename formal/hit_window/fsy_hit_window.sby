[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
multiclock off

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFSY_PROOF -I . --top fsy_hit_window_props -G PLANE_WIRES=2 fsy_pkg.sv fsy_hit_window.sv fsy_hit_window_checks.sv fsy_hit_window_props.sv
prep -top fsy_hit_window_props
async2sync

[files]
rtl/fsy_assert.svh
rtl/fsy_pkg.sv
rtl/fsy_hit_window.sv
formal/hit_window/fsy_hit_window_checks.sv
formal/hit_window/fsy_hit_window_props.sv
