[options]
mode cover
multiclock off
depth 24
timeout 3600

[engines]
smtbmc yices

[script]
# The model of decoupled.sby, starting in a state of the walk.
read_rtlil state.il

# The moves of the captured row, and a write to one of its lines.
chformal -cover -remove c:* c:c_move_commit c:c_motion_write %u %d

[files]
state.il $FV_STATE
