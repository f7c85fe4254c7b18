# Small layout of four banks for make pnr-drc-test: banks, power grid and port pins, no cells
set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
read_lef $platform/lef/sg13g2_tech.lef
read_lef $platform/lef/sg13g2_stdcell.lef
read_lef $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_1P_1024x32_c2_bm_bist.lef
read_verilog $::env(NVP_TEST_DIR)/banks.v
link_design drc_banks

# One column of two pairs needs a core of at least 654 x 1715 um
initialize_floorplan -die_area {0 0 720 1820} -core_area {20 20 700 1800} -site CoreSite
source $platform/make_tracks.tcl

set ::env(MACRO_PLACE_HALO) "40 40"
source $::env(NVP_ROOT)/syn/bank_macros.tcl
source $::env(NVP_ROOT)/syn/pdn.tcl
pdngen
place_pins -hor_layers Metal3 -ver_layers Metal2 -min_distance 1 -min_distance_in_tracks
write_db $::env(NVP_DB)
