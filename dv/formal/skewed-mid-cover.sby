[options]
mode cover
multiclock off
depth 20
timeout 3600

[engines]
smtbmc yices

[script]
# The model of skewed-stage, starting in the state its trace reached.
read_rtlil state.il
chformal -assert -remove c:r_*
chformal -assume -remove c:s_*
chformal -cover -remove c:c_* c:c_capture_takes %d c:c_move_commit %d c:c_swap_write %d

[files]
state.il $FV_STATE
