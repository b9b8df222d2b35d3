# Router tests: one router against the routing model, and a 4x4 mesh of routers with the figures

TESTS += router_unit
router_unit_FILES := dv/mesh/router/tb_router.f
router_unit_TOP   := tb_router
router_unit_ARGS  :=
router_unit_SEED  := 1

# Full-width coordinates (MESH_Y follows MESH_X), where no unicast x or y is off the mesh
TESTS += router_unit_16x16
router_unit_16x16_FILES  := dv/mesh/router/tb_router.f
router_unit_16x16_TOP    := tb_router
router_unit_16x16_PARAMS := MESH_X=16
router_unit_16x16_ARGS   :=
router_unit_16x16_SEED   := 2

# Directed: management table reads while the local link carries a flit in every cycle it can
TESTS += router_table_read_bound
router_table_read_bound_FILES := dv/mesh/router/tb_router.f
router_table_read_bound_TOP   := tb_router
router_table_read_bound_ARGS  :=
router_table_read_bound_SEED  := 1

TESTS += router_mesh
router_mesh_FILES := dv/mesh/router_mesh/tb_router_mesh.f
router_mesh_TOP   := tb_router_mesh
router_mesh_ARGS  :=
router_mesh_SEED  := 1

# Directed and random corners of the input FIFOs: a multicast and a unicast entering one VC together at
# every occupancy, drops at and behind the head, stalled outputs, and table reads on the local input
TESTS += router_fifo_corners
router_fifo_corners_FILES := dv/mesh/router/tb_router.f
router_fifo_corners_TOP   := tb_router
router_fifo_corners_ARGS  :=
router_fifo_corners_SEED  := 1
