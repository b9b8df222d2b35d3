# Power grid of the array
# The cells' rails and the M5, M6 and M7 stripes run in the margins and channels around the tiles,
# which use M7 for their own stripes, and M8 stripes over the whole die meet each tile's M7 pins.

add_global_connection -net VDD -pin_pattern {^VDD$} -power
add_global_connection -net VSS -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name CORE -power VDD -ground VSS

# Standard cells and stripes
define_pdn_grid -name array -voltage_domains CORE
add_pdn_stripe -grid array -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid array -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid array -layer M5 -width 0.12 -spacing 0.072 -pitch 5.4 -offset 0.3
add_pdn_stripe -grid array -layer M6 -width 0.288 -spacing 0.096 -pitch 5.4 -offset 0.513
add_pdn_stripe -grid array -layer M7 -width 0.288 -spacing 0.096 -pitch 10.8 -offset 0.513
add_pdn_stripe -grid array -layer M8 -width 0.48 -spacing 0.16 -pitch 10.8 -offset 1.08
add_pdn_connect -grid array -layers {M1 M2}
add_pdn_connect -grid array -layers {M2 M5}
add_pdn_connect -grid array -layers {M5 M6}
add_pdn_connect -grid array -layers {M6 M7}
add_pdn_connect -grid array -layers {M7 M8}

# Tiles
define_pdn_grid -name tiles -voltage_domains CORE -macro -cells chw_tile -halo {2 2 2 2}
add_pdn_connect -grid tiles -layers {M7 M8}
