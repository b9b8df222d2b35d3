// Reference routing function, shared by the router and mesh testbenches

package chw_router_model_pkg;
  import chw_pkg::*;

  localparam int KIND_NONE = -1;

  // Rules seen while routing one flit, for coverage
  typedef enum int {
    CASE_EMPTY,
    CASE_UTURN_N,
    CASE_UTURN_E,
    CASE_UTURN_S,
    CASE_UTURN_W,
    CASE_TURN_E,
    CASE_TURN_W,
    CASE_MISSING_N,
    CASE_MISSING_E,
    CASE_MISSING_S,
    CASE_MISSING_W,
    CASE_UNPROGRAMMED,
    CASE_OFF_MESH_X,
    CASE_OFF_MESH_Y,
    CASE_OFF_MESH_HOST,
    CASE_LOCAL_TO_LOCAL,
    CASE_HOST_FROM_NS,
    CASE_HOST_UNICAST,
    CASES
  } case_e;

  typedef logic [CASES-1:0] case_set_t;

  // Output set of a flit at router (x, y) arriving on in_port, or the RCNT_* kind it is dropped for.
  // entry is this router's table entry for the flit's group (ignored for unicast).
  function automatic void route_flit(input int mesh_x, input int mesh_y, input int x, input int y,
                                     input int in_port, input chw_route_t route,
                                     input chw_mcast_entry_t entry, output chw_port_mask_t mask,
                                     output int kind, output case_set_t cases);
    chw_dest_t dest;
    bit origin;
    mask   = '0;
    kind   = KIND_NONE;
    cases  = '0;
    origin = (x == 0) && (y == 0);

    if (!route.mcast) begin
      dest = chw_dest_t'(route.id);
      cases[CASE_OFF_MESH_X] = (int'(dest.x) >= mesh_x);
      cases[CASE_OFF_MESH_Y] = (int'(dest.y) >= mesh_y);
      cases[CASE_OFF_MESH_HOST] = dest.host && !(dest.x == 0 && dest.y == 0);
      if (cases[CASE_OFF_MESH_X] || cases[CASE_OFF_MESH_Y] || cases[CASE_OFF_MESH_HOST]) begin
        kind = RCNT_OFF_MESH;
        return;
      end
      if (int'(dest.x) != x) begin
        mask[(int'(dest.x)>x)?PORT_E : PORT_W] = 1'b1;
      end else if (int'(dest.y) != y) begin
        mask[(int'(dest.y)>y)?PORT_N : PORT_S] = 1'b1;
      end else if (dest.host) begin
        mask[PORT_W] = 1'b1;
        cases[CASE_HOST_UNICAST] = 1'b1;
      end else begin
        mask[PORT_L] = 1'b1;
      end
      // A route back out of the input port is the host addressing itself: off the mesh
      if (in_port != PORT_L && mask[in_port]) begin
        mask = '0;
        kind = RCNT_OFF_MESH;
        cases[CASE_OFF_MESH_HOST] = 1'b1;
      end
      return;
    end

    if (!entry.valid) begin
      kind = RCNT_UNPROGRAMMED;
      cases[CASE_UNPROGRAMMED] = 1'b1;
      return;
    end
    cases[CASE_EMPTY] = (entry.mask == '0);
    cases[CASE_UTURN_N] = (in_port == PORT_N) && entry.mask[PORT_N];
    cases[CASE_UTURN_E] = (in_port == PORT_E) && entry.mask[PORT_E];
    cases[CASE_UTURN_S] = (in_port == PORT_S) && entry.mask[PORT_S];
    cases[CASE_UTURN_W] = (in_port == PORT_W) && entry.mask[PORT_W];
    cases[CASE_TURN_E] = (in_port == PORT_N || in_port == PORT_S) && entry.mask[PORT_E];
    cases[CASE_TURN_W] = (in_port == PORT_N || in_port == PORT_S) && entry.mask[PORT_W] && !origin;
    cases[CASE_MISSING_N] = entry.mask[PORT_N] && (y == mesh_y - 1);
    cases[CASE_MISSING_E] = entry.mask[PORT_E] && (x == mesh_x - 1);
    cases[CASE_MISSING_S] = entry.mask[PORT_S] && (y == 0);
    cases[CASE_MISSING_W] = entry.mask[PORT_W] && (x == 0) && !origin;
    if (cases[CASE_MISSING_W:CASE_EMPTY] != '0) begin
      kind = RCNT_ILLEGAL_MASK;
      return;
    end
    cases[CASE_LOCAL_TO_LOCAL] = (in_port == PORT_L) && entry.mask[PORT_L];
    cases[CASE_HOST_FROM_NS] = origin && (in_port == PORT_N || in_port == PORT_S) && entry.mask[PORT_W];
    mask = entry.mask;
  endfunction

  function automatic int popcount(input chw_port_mask_t mask);
    int count = 0;
    for (int i = 0; i < PORTS; i++) count += int'(mask[i]);
    return count;
  endfunction

endpackage
