# Elaboration checks

set top $::env(ELAB_TOP)
set file_list $::env(ELAB_FILE_LIST)
set netlist $::env(ELAB_NETLIST)
set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# Read cell and macro views as blackboxes
yosys read_liberty -lib $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
foreach liberty [lsort [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_1P_*_typ_1p20V_25C.lib]] {
  yosys read_liberty -lib $liberty
}

# Elaborate the build
yosys read_slang -DSYNTHESIS --top $top -f $file_list
yosys hierarchy -check -top $top
yosys proc
yosys flatten

# Save the netlist for the undriven check, then check loops, drivers and latches
yosys write_json $netlist
yosys check -nolatches -assert
