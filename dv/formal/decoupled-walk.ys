# The passes of decoupled.sby, applied to the walk top. The make rule reads
# the design before them and simulates the walk after them.
hierarchy -top bslc_fv_walk_dec
proc
flatten

# The harness input that the decoupled build leaves unused would be removed
# here, but the replay needs every input of the harness in the trace.
setattr -set keep 1 w:u_fv.sdat_reloc_done_idx

setundef -anyseq
prep -top bslc_fv_walk_dec
check -assert
memory_map
opt -fast

# The draw unit's age diagonal holds zero, as in decoupled.sby.
connect -set u_fv.u_sctl.u_draw.slot_older_q[0] 1'0
connect -set u_fv.u_sctl.u_draw.slot_older_q[5] 1'0
connect -set u_fv.u_sctl.u_draw.slot_older_q[10] 1'0
connect -set u_fv.u_sctl.u_draw.slot_older_q[15] 1'0
setundef -anyseq

# What the proofs leave free is driven by the walk top's registers.
connect -set u_fv.u_sctl.u_core.u_prng.u_cipher.fv_random walk_random
connect -set u_fv.u_sctl.u_bij_chk.probe_free walk_probe
connect -set u_fv.u_sctl.u_resid_chk.probe_free walk_probe
async2sync
chformal -lower
