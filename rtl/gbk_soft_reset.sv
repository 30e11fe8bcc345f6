// =============================================================================
// gbk_soft_reset.sv : registered copies of the soft reset
// =============================================================================

module gbk_soft_reset
  import gbk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_request,
    output logic [SOFT_LEAVES-1:0] o_soft_rst
);

  // ---------------------------------------------------------------------------
  // Tree shape
  // ---------------------------------------------------------------------------
  // Roots, in the order of soft_leaf_e: front of the main path, back of the
  // main path with the MLSE, estimators with the CDR and adaptation, control
  localparam int ROOTS = 4;
  localparam int ROOT_OF[SOFT_LEAVES] = '{0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3};
  localparam int LEAF_STAGES = SOFT_RESET_DEPTH - 1;

  if (SOFT_RESET_DEPTH < 2) begin : g_too_shallow
    $error("soft reset needs a root and a leaf stage");
  end

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------
  // Every copy is kept, because synthesis would otherwise merge the flops of
  // one stage, whose inputs are equal, into one that drives every unit again.
  (* keep *) logic [ROOTS-1:0] root_r;
  (* keep *) logic [SOFT_LEAVES-1:0][LEAF_STAGES-1:0] leaf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_r <= '0;
      leaf_r <= '0;
    end else begin
      root_r <= {ROOTS{i_request}};
      for (int leaf = 0; leaf < SOFT_LEAVES; leaf++) begin
        leaf_r[leaf] <= LEAF_STAGES'({leaf_r[leaf], root_r[ROOT_OF[leaf]]});
      end
    end
  end

  always_comb begin
    for (int leaf = 0; leaf < SOFT_LEAVES; leaf++) begin
      o_soft_rst[leaf] = leaf_r[leaf][LEAF_STAGES-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [SOFT_RESET_DEPTH-1:0] request_history;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_history <= '0;
    end else begin
      request_history <= {request_history[SOFT_RESET_DEPTH-2:0], i_request};
    end
  end

  // Every unit enters and leaves soft reset in the same cycle
  a_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_soft_rst == '0 || o_soft_rst == '1);

  a_copy_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_soft_rst[0] == request_history[SOFT_RESET_DEPTH-1]);

  a_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_soft_rst));
`endif

endmodule
