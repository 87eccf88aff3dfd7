[options]
mode bmc
multiclock off
vcd_sim on
depth 25
timeout 3600

[engines]
abc bmc3

[script]
# The model of skewed-stage, starting where the stop rose. The way points
# after the capture request are left in, and the request comes first.
read_rtlil state.il

[files]
state.il $FV_STATE
