yosys -import

set file_list [expr {[info exists ::env(ELAB_FILE_LIST)] ? $::env(ELAB_FILE_LIST) : "rtl/sfx_duo.f"}]
set top [expr {[info exists ::env(ELAB_TOP)] ? $::env(ELAB_TOP) : "sfx_duo"}]
set out [expr {[info exists ::env(ELAB_OUT)] ? $::env(ELAB_OUT) : "build/elab"}]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# MACROS AND ICG AS BLACKBOXES
foreach macro {fakeram7_2048x39 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty -lib $lib_dir/$macro.lib
}
read_liberty -lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# ELABORATE
# The flow reads with the hierarchy kept, and slang then gives every module a
# port for each output of its modports. Two modules on one modport therefore
# drive the parent's net twice, which only a check before flattening sees.
read_slang -D SYNTHESIS --keep-hierarchy -f $file_list --top $top

# read_slang drives a variable that nothing assigns with a constant x buffer,
# so those buffers are dumped here and checked by check_elab.py.
tee -q -o $out/buffers.il dump t:\$buf

hierarchy -check -top $top
yosys proc

# UNDRIVEN AND MULTIPLY DRIVEN, PER MODULE
tee -o $out/check_hier.log check -assert

yosys flatten
hierarchy -top $top
opt_clean
tee -q -o $out/stat.json stat -json

# LATCHES
# With SYNTHESIS defined the clock gate is the ICG cell, so no latch is intended
# anywhere. A latch inferred in always_comb comes out of read_slang as a loop.
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_*

# COMBINATIONAL LOOPS
scc -select
select -assert-none %
select -clear

# UNDRIVEN, MULTIPLY DRIVEN AND LOOPS, FLATTENED
tee -o $out/check.log check -assert
