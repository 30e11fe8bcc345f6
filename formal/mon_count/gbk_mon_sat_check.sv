// =============================================================================
// gbk_mon_sat_check.sv : saturating monitor register checker
// =============================================================================

module gbk_mon_sat_check #(
    parameter int               WIDTH      = 48,
    parameter int               COUNT      = 1,
    parameter int               STEP_WIDTH = 8,
    parameter logic [WIDTH-1:0] LIMIT      = '1
) (
    input logic i_clk,
    input logic i_restart,

    // Where i_load is set, i_value must take i_base, plus i_step if i_add is
    // set, clamped at the all-ones value, at the next edge
    input logic                             i_load,
    input logic                             i_add,
    input logic [COUNT-1:0][     WIDTH-1:0] i_base,
    input logic [COUNT-1:0][STEP_WIDTH-1:0] i_step,
    input logic [COUNT-1:0][     WIDTH-1:0] i_value,

    input logic i_saturated_event
);

  localparam logic [WIDTH-1:0] MAX = '1;

  // ---------------------------------------------------------------------------
  // Previous cycle, with the sum kept one bit wider than the register
  // ---------------------------------------------------------------------------
  logic                      seen_r = 1'b0;
  logic                      restart_r;
  logic                      load_r;
  logic [COUNT-1:0][WIDTH:0] total_r;

  always_ff @(posedge i_clk) begin
    seen_r    <= 1'b1;
    restart_r <= i_restart;
    load_r    <= i_load;
    for (int k = 0; k < COUNT; k++) begin
      total_r[k] <= (WIDTH + 1)'(i_base[k]) + (i_add ? (WIDTH + 1)'(i_step[k]) : '0);
    end
  end

  logic checked;
  logic overflow;

  assign checked = seen_r && !restart_r;

  always_comb begin
    overflow = 1'b0;
    for (int k = 0; k < COUNT; k++) begin
      if (total_r[k] > (WIDTH + 1)'(MAX)) overflow = 1'b1;
    end
  end

  // A limit below the all-ones value is a bound that the register must keep
  logic [COUNT-1:0] beyond_limit;

  for (genvar k = 0; k < COUNT; k++) begin : g_limit
    if (LIMIT == MAX) begin : g_full
      assign beyond_limit[k] = 1'b0;
    end else begin : g_bound
      assign beyond_limit[k] = i_value[k] > LIMIT;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The proof reads immediate assertions, and simulation the same properties
  // as concurrent ones.
`ifdef FORMAL
  always_comb begin
    for (int k = 0; k < COUNT; k++) begin
      if (checked && load_r && total_r[k] > (WIDTH + 1)'(MAX)) begin
        assert (i_value[k] == MAX);
      end
      if (checked && load_r && total_r[k] <= (WIDTH + 1)'(MAX)) begin
        assert (i_value[k] == total_r[k][WIDTH-1:0]);
      end
      if (!i_restart) begin
        assert (!beyond_limit[k]);
      end
    end
    if (checked && load_r && overflow) begin
      assert (i_saturated_event);
    end
  end
`else
  for (genvar k = 0; k < COUNT; k++) begin : g_value
    a_clamped_at_max :
    assert property (@(posedge i_clk)
        checked && load_r && total_r[k] > (WIDTH + 1)'(MAX) |-> i_value[k] == MAX);

    a_exact_below_max :
    assert property (@(posedge i_clk)
        checked && load_r && total_r[k] <= (WIDTH + 1)'(MAX) |-> i_value[k] == total_r[k][WIDTH-1:0]);

    a_within_limit :
    assert property (@(posedge i_clk) !i_restart |-> !beyond_limit[k]);
  end

  a_saturation_flagged :
  assert property (@(posedge i_clk) checked && load_r && overflow |-> i_saturated_event);
`endif

endmodule
