# =============================================================================
# cells.tcl : netlist flattened onto the Liberty functions of its cells
# =============================================================================
# Environment: GATE_NETLIST, GATE_LIBS, GATE_ICG, GATE_FLAT
yosys -import

foreach name {GATE_NETLIST GATE_LIBS GATE_ICG GATE_FLAT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "FAIL gate: $name not set"
  }
}

# ============================================================================
# Netlist
# ============================================================================
# Every net of the netlist keeps its name. The pin wires of the cells, which
# flattening adds, are purged below, because they would double the size of the
# model.
read_verilog $::env(GATE_NETLIST)
setattr -set keep 1 w:*

# ============================================================================
# Cell models
# ============================================================================
# The RAM macros stay black boxes, so the testbench's behavioural models fill
# them. Every standard cell becomes a module of Yosys gates from its Liberty
# function. The clock gates, whose function is a statetable, are skipped by
# read_liberty and come from GATE_ICG.
set macros 0
set cells 0
foreach lib $::env(GATE_LIBS) {
  if {[regexp {^fake(ram|regfile)} [file tail $lib]]} {
    read_liberty -lib $lib
    incr macros
  } else {
    read_liberty -ignore_miss_func $lib
    incr cells
  }
}
if {$macros == 0 || $cells == 0} {
  error "FAIL gate: no macro or standard-cell Liberty file in GATE_LIBS"
}
read_verilog $::env(GATE_ICG)

# ============================================================================
# Flat model
# ============================================================================
# hierarchy -check stops on a cell that no Liberty function or model defines.
# Every module of the netlist carries keep_hierarchy from the hierarchical
# synthesis, which is removed so that the slice becomes one module.
hierarchy -check -top blr_slice
yosys proc
setattr -mod -unset keep_hierarchy
flatten -noscopeinfo
hierarchy -top blr_slice
opt_clean -purge

# Only Yosys gates and the macros may be left.
select -assert-none t:* t:\$* %d t:fakeram* %d t:fakeregfile* %d
select -assert-any t:fakeram* t:fakeregfile* %u

tee -o $::env(GATE_FLAT).stat stat
write_verilog -noattr $::env(GATE_FLAT)
