[options]
mode bmc
multiclock off
vcd_sim on
depth 20
timeout 3600

[engines]
abc bmc3

[script]
# The model of skewed-stage, starting in the state its trace reached.
read_rtlil state.il
chformal -assert -remove c:r_*
chformal -assume -remove c:s_*

[files]
state.il $FV_STATE
