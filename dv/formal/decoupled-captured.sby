[options]
mode bmc
multiclock off
depth 24
timeout 3600

[engines]
smtbmc --nopresat yices

[script]
# The model of decoupled.sby, starting in a state of the walk.
read_rtlil state.il

[files]
state.il $FV_STATE
