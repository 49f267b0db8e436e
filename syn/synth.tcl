set pdk [expr {[info exists ::env(PDK_ROOT)] ? $::env(PDK_ROOT) : "/opt/pdk"}]
set cells $pdk/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set macros {}
set area_libs [list -liberty $cells]
foreach macro {RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist} {
  lappend macros $pdk/ihp-sg13g2/libs.ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
  lappend area_libs -liberty [lindex $macros end]
}
set out build/syn
file mkdir $out

# abc buffers and sizes against this drive and load
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell sg13g2_buf_4"
puts $constr "set_load 6.0"
close $constr

# A flat kmap_top needs about 25 GB and several hours, so every unit is
# synthesized and timed alone. The eight stages are one module whose stage
# number is an input port, timed here as a free input.
set units {kmap_csr kmap_prs kmap_dep kmap_stage}
# SYN_UNITS picks a subset
if {[info exists ::env(SYN_UNITS)]} {
  set units $::env(SYN_UNITS)
}

set failed {}
foreach unit $units {
  yosys design -reset
  yosys read_liberty -lib $cells
  foreach lib $macros {
    yosys read_liberty -lib $lib
  }
  yosys read_slang -f rtl/kmap.f --top $unit

  # generic synthesis, then the slow corner cells
  yosys synth -top $unit -flatten
  yosys dfflibmap -liberty $cells

  # abc starts every input at zero and never sees the input delay in kmap.sdc,
  # so paths from unit ports are the first to fail in sta.tcl.
  yosys abc -D 10417 -liberty $cells -constr $out/abc.constr

  yosys opt_clean -purge
  yosys setundef -zero
  yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
  yosys splitnets -ports
  yosys rename -wire -suffix _reg t:sg13g2_df*
  yosys tee -o $out/$unit.stat stat {*}$area_libs
  yosys write_verilog -noattr -noexpr $out/$unit.v

  set ::env(SYN_UNIT) $unit
  set ::env(SYN_OUT) $out
  if {[catch {exec sta -no_init -no_splash -exit syn/sta.tcl > $out/$unit.sta.rpt 2>@1}]} {
    lappend failed $unit
  }
}

if {[llength $failed]} {
  error "negative setup slack or no timing in: $failed"
}
