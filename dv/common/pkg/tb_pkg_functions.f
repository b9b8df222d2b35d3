rtl/common/chw_pkg.sv
dv/common/pkg/tb_pkg_functions.sv
