# ============================================================================
# window_first_tag.eqy : first open tag of a window after a drain bubble
# ============================================================================

[gold]
read_verilog -Igold/rtl gold/rtl/vmd_gather_sched_window.v gold/dv/mutants/equiv/drain_hold_window.v

[gate]
read_verilog -Igate/rtl gate/rtl/vmd_gather_sched_window.v gate/dv/mutants/equiv/drain_hold_window.v

[script]
prep -flatten -top drain_hold_window

# The two first-tag registers differ only while no list or one list is open
# during a drain, so the tag and accept logic around them is proved as one
# piece. Left as match points, its nets would cut that state loose.
[match drain_hold_window]
gold-nomatch drain_held_reg,drain_seen,u_window.drain,u_window.first_tag_*,u_window.bubble*,u_window.tag_open_*,u_window.ready,u_window.eligible,u_window.granted,u_window.accept*,u_window.i_issue,u_window.i_ready,u_window.list_end,u_window.shift
gate-nomatch drain_held_reg,drain_seen,u_window.drain,u_window.first_tag_*,u_window.bubble*,u_window.tag_open_*,u_window.ready,u_window.eligible,u_window.granted,u_window.accept*,u_window.i_issue,u_window.i_ready,u_window.list_end,u_window.shift

[collect *]
join *

# Ports that the window also reads back stay inside the piece that drives them
[partition *]
sticky lists_open,accept_is_i

[strategy pdr]
use sby
engine abc pdr
