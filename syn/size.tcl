yosys -import

set file_list [expr {[info exists ::env(SIZE_FILE_LIST)] ? $::env(SIZE_FILE_LIST) : "rtl/sfx_duo.f"}]
set top [expr {[info exists ::env(SIZE_TOP)] ? $::env(SIZE_TOP) : "sfx_duo"}]
set out [expr {[info exists ::env(SIZE_OUT)] ? $::env(SIZE_OUT) : "build/size"}]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# MACROS AND ICG AS BLACKBOXES
foreach macro {fakeram7_2048x39 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty -lib $lib_dir/$macro.lib
}
read_liberty -lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# ELABORATE, KEEPING EVERY MODULE
read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions -f $file_list --top $top
hierarchy -check -top $top
yosys proc
opt_clean

# Flop arrays are counted before memory mapping turns them into flops.
tee -q -o $out/arrays.json stat -json

# GENERIC GATES
synth -top $top -noabc
tee -q -o $out/gates.json stat -json
