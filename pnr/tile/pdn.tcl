# Power grid of the tile
# The cells' rails and the M5 and M6 stripes run beside the core, which keeps M7 free, and M7
# stripes over the whole tile meet the core's M6 pins. The M7 stripes alone are the tile's supply
# pins, which the array's M8 stripes meet. Every shape of the grid as a pin would put about 23,000
# via arrays in the tile's LEF, and the array's grid step would need more than 4 GB for them.
# The register files take their M4 rails to the M5 stripes.

add_global_connection -net VDD -pin_pattern {^VDD$} -power
add_global_connection -net VSS -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name CORE -power VDD -ground VSS

# Standard cells and stripes
define_pdn_grid -name tile -voltage_domains CORE -pins M7
add_pdn_stripe -grid tile -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid tile -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid tile -layer M5 -width 0.12 -spacing 0.072 -pitch 5.4 -offset 0.3
add_pdn_stripe -grid tile -layer M6 -width 0.288 -spacing 0.096 -pitch 5.4 -offset 0.513
add_pdn_stripe -grid tile -layer M7 -width 0.288 -spacing 0.096 -pitch 10.8 -offset 0.513
add_pdn_connect -grid tile -layers {M1 M2}
add_pdn_connect -grid tile -layers {M2 M5}
add_pdn_connect -grid tile -layers {M5 M6}
add_pdn_connect -grid tile -layers {M6 M7}

# Core
define_pdn_grid -name core -voltage_domains CORE -macro -cells chw_core -halo {2 2 2 2}
add_pdn_connect -grid core -layers {M6 M7}

# Register files
define_pdn_grid -name srams -voltage_domains CORE -macro -default -halo {2 2 2 2}
add_pdn_connect -grid srams -layers {M4 M5}
