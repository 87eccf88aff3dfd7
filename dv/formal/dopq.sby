[options]
mode prove
multiclock off
depth 4
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL -f dv/formal/dopq.f --top bslc_fv_dopq
prep -top bslc_fv_dopq

[files]
rtl rtl
dv/checkers dv/checkers
dv/formal dv/formal
