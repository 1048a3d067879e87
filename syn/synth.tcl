yosys -import

proc env_or { name default } {
  if { [info exists ::env($name)] && $::env($name) ne "" } {
    return $::env($name)
  }
  return $default
}

set top [env_or SYN_TOP erx_lane]
set out_dir $::env(SYN_OUT)
set liberty $::env(SYN_LIBERTY)
set period $::env(SYN_PERIOD)
set keep_cost $::env(SYN_KEEP_COST)

set lib_args {}
foreach lib $liberty {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell [env_or SYN_DONT_USE {}] {
  lappend dont_use_args -dont_use $cell
}
set param_args {}
foreach param [env_or SYN_PARAMS {}] {
  lappend param_args -G $param
}

# CELLS AND MACROS AS BLACKBOXES
read_liberty -overwrite -setattr liberty_cell -lib {*}$liberty

# ELABORATION
# Instance caching makes identical instances share one module, so each
# distinct module is synthesized once.
read_slang -D SYNTHESIS -D ERX_ASAP7_MACRO --keep-hierarchy \
  --disable-instance-caching=false --ignore-assertions \
  --top $top {*}$param_args -f [env_or SYN_RTL_F rtl/erx_lane.f]
setattr -unset init
hierarchy -check -top $top

# COARSE SYNTHESIS
synth -run :fine -top $top

# HIERARCHY TO KEEP
# A module is kept when it is large and used in more than one place, so that
# identical copies are synthesized once. Every other module is flattened into
# its parent, because abc times each module alone and a pipeline stage cut by
# a module boundary would be mapped without its true input arrival times. The
# units stay whole for the per-unit report. The cost estimate stops at a
# blackbox unless the box is kept, and it does not look below a module that
# is already kept, so the units are marked last.
proc escape { name } {
  regsub -all {([][*?\\])} $name {\\\1} pattern
  return $pattern
}
setattr -mod -set keep_hierarchy 1 =A:blackbox
keep_hierarchy -min_cost $keep_cost
foreach module [tee -q -s result.string select -list-mod A:keep_hierarchy] {
  set pattern [escape $module]
  scan [tee -q -s result.string select -count "t:$pattern"] %d uses
  if { $uses < 2 } {
    setattr -mod -unset keep_hierarchy $pattern
  }
}
foreach unit [env_or SYN_KEEP {}] {
  setattr -mod -set keep_hierarchy 1 "$unit\$*"
}

# Extra techmap files, such as the adder carry unit of the layout flow.
set map_args {}
foreach map [env_or SYN_EXTRA_MAP {}] {
  lappend map_args -extra-map $map
}
synth -flatten -run coarse:fine -top $top {*}$map_args
synth -run fine: -noabc -top $top {*}$map_args

# MAPPING
# The abc script is the default one for a liberty target without its
# equivalence sweeps, which stall on the large XOR trees of the phase
# detector, and with buffering extended to the module inputs. A kept module is
# a replicated slice whose inputs fan out widely, and nothing else buffers
# them before layout.
yosys rename -wire
dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero
set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell $::env(SYN_DRIVER)"
puts $constr "set_load $::env(SYN_LOAD)"
close $constr
set abc_script "+strash;dc2;&get,-n;&dch,-f;&nf,{D};&put;buffer,-p;upsize,{D};dnsize,{D};stime,-p"
abc -D $period -constr $out_dir/abc.constr -script $abc_script {*}$lib_args {*}$dont_use_args
opt_clean -purge
splitnets

# REPORTS AND NETLIST
tee -q -o $out_dir/check.txt check -mapped -assert
tee -q -o $out_dir/stat.txt stat {*}$lib_args -top $top
tee -q -o $out_dir/stat.json stat -json -hierarchy {*}$lib_args -top $top
write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
