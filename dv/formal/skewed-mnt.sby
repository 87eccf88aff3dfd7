[options]
mode bmc
multiclock off
vcd_sim on
depth 20
timeout 3600

[engines]
abc bmc3

[script]
# The IDF cipher is replaced by the table of bslc_fv_idf_cipher.sv.
exec -- grep -v bslc_idf_cipher.v rtl/bslc_skewed.f > fv_rtl.f
read_slang -U SYNTHESIS -D FORMAL -D FV_MNT -f fv_rtl.f -f dv/formal/sctl.f --top bslc_fv_sctl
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
setundef -anyseq

# The bit-level engine takes no undefined bits, and the mapped cells would
# bring some back.
techmap
opt -fast
setundef -anyseq

[files]
rtl rtl
dv/checkers dv/checkers
dv/formal dv/formal
