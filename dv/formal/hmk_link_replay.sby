# =============================================================================
# hmk_link_replay.sby
# Replay buffer order, loss and overflow proof
# =============================================================================

[tasks]
depth4
depth8

[options]
mode prove

[engines]
abc pdr

[script]
# The buffer is cut to four or eight words, and the sequence number keeps
# twice the buffer as in the shipped package.
depth4: !sed -e 's/REPLAY_DEPTH = 128;/REPLAY_DEPTH = 4;/' -e 's/SEQ_W = 8;/SEQ_W = 3;/' hmk_pkg.sv > hmk_pkg_small.sv
depth4: !grep -q 'REPLAY_DEPTH = 4;' hmk_pkg_small.sv
depth8: !sed -e 's/REPLAY_DEPTH = 128;/REPLAY_DEPTH = 8;/' -e 's/SEQ_W = 8;/SEQ_W = 4;/' hmk_pkg.sv > hmk_pkg_small.sv
depth8: !grep -q 'REPLAY_DEPTH = 8;' hmk_pkg_small.sv
read_slang -DFORMAL --top hmk_link_replay_prop hmk_pkg_small.sv hmk_secded_enc.sv hmk_secded_dec.sv hmk_tmr_reg.sv hmk_ram_1r1w.sv hmk_link_replay.sv hmk_link_replay_prop.sv
prep -top hmk_link_replay_prop
memory_map
# The buffer starts at zero and the voted copies are merged, so that the
# constant body bits fold away. A word read from the wrong place still shows,
# because the watched word can be given a body that no other word has.
setattr -unset keep
setundef -zero -init
opt

[files]
rtl/hmk_pkg.sv
rtl/prim/hmk_secded_enc.sv
rtl/prim/hmk_secded_dec.sv
rtl/prim/hmk_tmr_reg.sv
rtl/prim/hmk_ram_1r1w.sv
rtl/link/hmk_link_replay.sv
dv/formal/hmk_link_replay_prop.sv
