[options]
mode bmc
multiclock off
depth 20
timeout 3600

[engines]
smtbmc --nopresat yices

[script]
# The IDF cipher is replaced by the table of bslc_fv_idf_cipher.sv.
exec -- grep -v bslc_idf_cipher.v rtl/bslc_decoupled.f > fv_rtl.f
read_slang -U SYNTHESIS -D FORMAL -f fv_rtl.f -f dv/formal/sctl_dec.f --top bslc_fv_sctl
hierarchy -top bslc_fv_sctl
proc
flatten

# The random source of the table cipher and the checkers' probes become
# inputs, which are free in every cycle as well, so that a replayed walk
# can give them values.
expose -input w:u_sctl.u_core.u_prng.u_cipher.fv_random w:u_sctl.u_bij_chk.probe_free w:u_sctl.u_resid_chk.probe_free

# Every other undefined bit is a free input.
setundef -anyseq
prep -top bslc_fv_sctl

# A multiply driven net means that the model is not the RTL.
check -assert

# Small memories as flops, which the solver takes faster than arrays.
memory_map
opt -fast

# The diagonal of the draw unit's age matrix is only ever reset, and prep
# leaves such flops undriven, which the next line would make free in every
# cycle. They hold zero.
connect -set u_sctl.u_draw.slot_older_q[0] 1'0
connect -set u_sctl.u_draw.slot_older_q[5] 1'0
connect -set u_sctl.u_draw.slot_older_q[10] 1'0
connect -set u_sctl.u_draw.slot_older_q[15] 1'0
setundef -anyseq

# The reset becomes synchronous here, as the prep of every run does, so that
# the replay that starts a run from a reached state can evaluate the checks.
async2sync

[files]
rtl rtl
dv/checkers dv/checkers
dv/formal dv/formal
