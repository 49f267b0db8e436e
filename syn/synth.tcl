set pdk [expr {[info exists ::env(PDK_ROOT)] ? $::env(PDK_ROOT) : "/opt/pdk"}]
set cells $pdk/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set unit $::env(SYN_UNIT)
set out $::env(SYN_OUT)
set stages $::env(SYN_STAGES)

set macros {}
set area_libs [list -liberty $cells]
foreach macro {RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist} {
  lappend macros $pdk/ihp-sg13g2/libs.ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
  lappend area_libs -liberty [lindex $macros end]
}
file mkdir $out

# abc buffers and sizes against this drive and load
set constr [open $out/$unit.abc.constr w]
puts $constr "set_driving_cell sg13g2_buf_4"
puts $constr "set_load 6.0"
close $constr

# Every unit of the top is synthesized in its own process, because a flat
# kmap_top needs about 25 GB. The top itself keeps the units as black boxes
# and holds only its own glue.
set units {kmap_csr kmap_prs kmap_dep kmap_stage}
set slang_args [list -f rtl/kmap.f --top $unit]
if {$unit eq "kmap_top"} {
  foreach box $units {
    lappend slang_args --blackboxed-module $box
  }
}
if {$unit in {kmap_top kmap_csr}} {
  lappend slang_args -G STAGES=$stages
}

yosys read_liberty -lib $cells
foreach lib $macros {
  yosys read_liberty -lib $lib
}
yosys read_slang {*}$slang_args

# generic synthesis, then the slow corner cells
yosys synth -top $unit -flatten
yosys dfflibmap -liberty $cells

# abc starts every input at zero and never sees the input delay in kmap.sdc,
# so paths from unit ports are the first to fail in sta.tcl.
yosys abc -D 10417 -liberty $cells -constr $out/$unit.abc.constr

yosys opt_clean -purge
yosys setundef -zero
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys splitnets
yosys rename -wire -suffix _reg t:sg13g2_df*
yosys tee -o $out/$unit.stat stat {*}$area_libs
yosys write_verilog -noattr -noexpr $out/$unit.v

# The unit netlists have no parameters left, so the instances of the top
# lose theirs.
if {$unit eq "kmap_top"} {
  set file [open $out/$unit.v]
  set lines [split [read $file] "\n"]
  close $file
  set kept {}
  set cell ""
  foreach line $lines {
    if {$cell eq ""} {
      if {![regexp {^  (kmap_\w+) #\($} $line -> cell]} {
        lappend kept $line
      }
    } elseif {[regexp {^  \) (.*)$} $line -> rest]} {
      lappend kept "  $cell $rest"
      set cell ""
    }
  }
  set file [open $out/$unit.v w]
  puts -nonewline $file [join $kept "\n"]
  close $file
}
