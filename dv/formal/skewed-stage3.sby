[options]
mode bmc
multiclock off
vcd_sim on
depth 20
timeout 3600

[engines]
abc bmc3

[script]
# The model of skewed-stage, starting where the capture pass was taken. The
# way points after its commit are left in, and the commit comes first.
read_rtlil state.il

[files]
state.il $FV_STATE
