[options]
mode cover
multiclock off
depth 22
timeout 3600

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL -f dv/formal/sctl.f --top bslc_fv_sctl
hierarchy -top bslc_fv_sctl
proc
flatten

# Every undefined bit, the free probes among them, is a free input.
setundef -anyseq
prep -top bslc_fv_sctl

# A multiply driven net means that the model is not the RTL.
check -assert

# Small memories as flops, which the solver takes faster than arrays.
memory_map
opt -fast

[files]
rtl rtl
dv/checkers dv/checkers
dv/formal dv/formal
