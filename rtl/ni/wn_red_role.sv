// ============================================================================
// wn_red_role.sv : physical set and tree role of one reduction group
// ============================================================================

// The set and root are registered on take_i and the role is loaded on load_i,
// at the earliest one edge later, so the role logic has a whole tile cycle.

module wn_red_role
  import wn_pkg::*;
#(
    parameter wn_cfg_t Cfg = WnCfgDefault
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            take_i,
    input  logic          [ WnMaxTiles-1:0] set_i,
    input  logic          [WnCoordBits-1:0] root_x_i,
    input  logic          [WnCoordBits-1:0] root_y_i,
    input  logic                            load_i,
    input  wn_harvest_t                     harvest_i,
    input  logic          [WnCoordBits-1:0] self_x_i,
    input  logic          [WnCoordBits-1:0] self_y_i,
    output wn_red_group_t                   role_o
);

  localparam int unsigned NumX = Cfg.num_x;
  localparam int unsigned NumY = Cfg.num_y;
  localparam int unsigned NumTiles = num_tiles(Cfg);
  localparam int unsigned IndexBits = clog2_min1(NumTiles);

  typedef logic [WnCoordBits:0] pos_t;

  // --------------------------------------------------------------------------
  // Taken inputs
  // --------------------------------------------------------------------------

  logic [   NumTiles-1:0] set_q;
  logic [WnCoordBits-1:0] root_x_q;
  logic [WnCoordBits-1:0] root_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q    <= '0;
      root_x_q <= '0;
      root_y_q <= '0;
    end else if (take_i) begin
      set_q    <= set_i[NumTiles-1:0];
      root_x_q <= root_x_i;
      root_y_q <= root_y_i;
    end
  end

  // --------------------------------------------------------------------------
  // Position of an index relative to the root along one dimension
  // --------------------------------------------------------------------------

  // Far side (half B in Y, west in X) and distance from the root in travel
  // order. In a ring the near side holds the offsets below split, where
  // split is ceil(count/2) in Y and floor(count/2) + 1 in X; in a line it
  // holds the indices at and after the root.
  function automatic logic [WnCoordBits+1:0] rel_pos(
      input logic [WnCoordBits-1:0] index, input logic [WnCoordBits-1:0] root, input pos_t count,
      input logic line, input pos_t split);
    pos_t offset;
    logic far;
    pos_t reach;
    if (line) begin
      far   = index < root;
      reach = far ? pos_t'(root - index) : pos_t'(index - root);
    end else begin
      offset = pos_t'(index) - pos_t'(root);
      if (index < root) offset = offset + count;
      far   = offset >= split;
      reach = far ? count - offset : offset;
    end
    return {far, reach};
  endfunction

  pos_t ex;
  pos_t ey;
  pos_t split_x;
  pos_t split_y;

  assign ex      = harvest_i.x.count;
  assign ey      = harvest_i.y.count;
  assign split_x = (ex >> 1) + pos_t'(1);
  assign split_y = (ey >> 1) + pos_t'(ey[0]);

  logic [WnMaxDim-1:0] row_far;
  pos_t                row_dist  [WnMaxDim];
  logic [WnMaxDim-1:0] col_far;
  pos_t                col_dist  [WnMaxDim];
  logic [WnMaxDim-1:0] col_trunk;

  always_comb begin
    for (int i = 0; i < WnMaxDim; i++) begin
      {row_far[i], row_dist[i]} = rel_pos(WnCoordBits'(i), root_y_q, ey, harvest_i.y.line, split_y);
      {col_far[i], col_dist[i]} = rel_pos(WnCoordBits'(i), root_x_q, ex, harvest_i.x.line, split_x);
      col_trunk[i] = (WnCoordBits'(i) == root_x_q);
    end
  end

  // --------------------------------------------------------------------------
  // Role
  // --------------------------------------------------------------------------

  logic [WnMaxDim-1:0] row_any;
  logic [WnMaxDim-1:0] own_row;
  logic                self_far_y;
  pos_t                self_dist_y;
  logic                self_far_x;
  pos_t                self_dist_x;

  always_comb begin
    row_any = '0;
    own_row = '0;
    for (int y = 0; y < int'(NumY); y++) begin
      row_any[y] = |set_q[IndexBits'(y*NumX)+:NumX];
      if (self_y_i == WnCoordBits'(y)) own_row[NumX-1:0] = set_q[IndexBits'(y*NumX)+:NumX];
    end
  end

  assign self_far_y  = row_far[self_y_i];
  assign self_dist_y = row_dist[self_y_i];
  assign self_far_x  = col_far[self_x_i];
  assign self_dist_x = col_dist[self_x_i];

  // Members at or beyond this tile (ge) and beyond it (gt) along its trunk
  // half or its half-row, the far trunk half of the root, and the east and
  // west half-rows of this tile's row
  logic trunk_ge;
  logic trunk_gt;
  logic trunk_far;
  logic branch_ge;
  logic branch_gt;
  logic east_any;
  logic west_any;

  always_comb begin
    trunk_ge  = 1'b0;
    trunk_gt  = 1'b0;
    trunk_far = 1'b0;
    for (int y = 0; y < WnMaxDim; y++) begin
      if (row_any[y] && row_far[y] == self_far_y) begin
        trunk_ge = trunk_ge || (row_dist[y] >= self_dist_y);
        trunk_gt = trunk_gt || (row_dist[y] > self_dist_y);
      end
      trunk_far = trunk_far || (row_any[y] && row_far[y]);
    end
    branch_ge = 1'b0;
    branch_gt = 1'b0;
    east_any  = 1'b0;
    west_any  = 1'b0;
    for (int x = 0; x < WnMaxDim; x++) begin
      if (own_row[x] && !col_trunk[x]) begin
        if (col_far[x] == self_far_x) begin
          branch_ge = branch_ge || (col_dist[x] >= self_dist_x);
          branch_gt = branch_gt || (col_dist[x] > self_dist_x);
        end
        east_any = east_any || !col_far[x];
        west_any = west_any || col_far[x];
      end
    end
  end

  logic                          on_trunk;
  logic                          root_here;
  logic                          member;
  logic                          node;
  logic     [WnRedInputBits-1:0] inputs;
  wn_port_e                      parent;

  assign on_trunk  = (self_x_i == root_x_q);
  assign root_here = on_trunk && (self_y_i == root_y_q);
  assign member    = own_row[self_x_i];
  assign node      = on_trunk ? (root_here || trunk_ge) : branch_ge;

  always_comb begin
    inputs = WnRedInputBits'(member);
    parent = WnPortLocal;
    if (on_trunk) begin
      inputs = inputs + WnRedInputBits'(trunk_gt) + WnRedInputBits'(east_any) +
          WnRedInputBits'(west_any) + WnRedInputBits'(root_here && trunk_far);
      if (!root_here) parent = self_far_y ? WnPortNorth : WnPortSouth;
    end else begin
      inputs = inputs + WnRedInputBits'(branch_gt);
      parent = self_far_x ? WnPortEast : WnPortWest;
    end
    if (!node) begin
      inputs = '0;
      parent = WnPortLocal;
    end
  end

  // --------------------------------------------------------------------------
  // Physical set: rows, then columns, moved to their physical index
  // --------------------------------------------------------------------------

  logic [    NumX-1:0] phys_rows[NumY];
  logic [NumTiles-1:0] phys_set;

  always_comb begin
    for (int y = 0; y < int'(NumY); y++) begin
      logic [WnCoordBits-1:0] ly;
      ly           = line_pos(harvest_i.y, WnCoordBits'(y), NumY);
      phys_rows[y] = '0;
      for (int r = 0; r < int'(NumY); r++) begin
        if (ly == WnCoordBits'(r)) phys_rows[y] = set_q[IndexBits'(r*NumX)+:NumX];
      end
    end
    for (int y = 0; y < int'(NumY); y++) begin
      for (int x = 0; x < int'(NumX); x++) begin
        logic [WnCoordBits-1:0] lx;
        lx                             = line_pos(harvest_i.x, WnCoordBits'(x), NumX);
        phys_set[IndexBits'(y*NumX+x)] = 1'b0;
        for (int k = 0; k < int'(NumX); k++) begin
          if (lx == WnCoordBits'(k)) phys_set[IndexBits'(y*NumX+x)] = phys_rows[y][k];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  wn_red_group_t role_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_q <= '0;
    end else if (load_i) begin
      role_q         <= '0;
      role_q.root_x  <= root_x_q;
      role_q.root_y  <= root_y_q;
      role_q.on_tree <= node;
      role_q.member  <= member;
      role_q.is_root <= root_here;
      role_q.parent  <= parent;
      role_q.inputs  <= inputs;
      role_q.set     <= WnMaxTiles'(phys_set);
    end
  end

  assign role_o = role_q;

  // Set bits of absent tiles are never taken
  // verilator lint_off UNUSEDSIGNAL
  logic [WnMaxTiles-1:0] unused_set;
  logic                  unused_valid;
  assign unused_set   = set_i;
  assign unused_valid = harvest_i.valid;
  // verilator lint_on UNUSEDSIGNAL

endmodule
