# ============================================================================
# modules.tcl : kept modules laid out once, ports untouched
# ============================================================================

# A unit linked with its hierarchy is proved module by module against the
# RTL. laypnr would otherwise punch new ports into the modules for buffers,
# the clock tree and rebuilt logic, and lay out each copy of a module apart,
# so no module would keep the ports of its text. The setting is stored in the
# design and holds for every later step.
if {[info exists ::env(OPENROAD_HIERARCHICAL)] && $::env(OPENROAD_HIERARCHICAL)} {
  set_opt_config -share_modules 1
}
