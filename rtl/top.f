rtl/top/chw_tile.sv
rtl/top/chw_mesh.sv
rtl/top/chw_top.sv
