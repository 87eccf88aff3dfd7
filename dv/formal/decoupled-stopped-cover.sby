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

# Misses after the pointer has wrapped, and the capture of the stopped row.
chformal -cover -remove c:* c:c_mshr_pair_row c:c_capture_takes %u c:c_capture_drop %u c:c_evict_pass %u c:c_draw_held %u %d

[files]
state.il $FV_STATE
