// =============================================================================
// gbk_cal_acc.sv : calibration accumulators, trim codes and residues
// =============================================================================

module gbk_cal_acc
  import gbk_pkg::*;
  import gbk_cal_pkg::*;
#(
    parameter int SYMBOLS = 128,
    parameter bit GAIN    = 1'b0,

    localparam int INTERLEAVES = SYMBOLS / 2,
    localparam int INDEX_BITS  = $clog2(INTERLEAVES),
    localparam int RES_BITS    = GAIN ? RES_GAIN_BITS : RES_OFFSET_BITS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    input logic i_en,
    input logic i_live,

    // Stored values, the start values
    input trim_t [INTERLEAVES-1:0]               i_trim,
    input logic  [INTERLEAVES-1:0][RES_BITS-1:0] i_res,

    // Write slot of the update pass
    input logic                   i_slot,
    input logic                   i_write,
    input logic  [INDEX_BITS-1:0] i_index,
    input step_t                  i_step,
    input logic                   i_track,

    output trim_t [INTERLEAVES-1:0]               o_trim,
    output logic  [INTERLEAVES-1:0][RES_BITS-1:0] o_res,
    output logic                                  o_saturated,
    output logic                                  o_settled
);

  typedef logic signed [RES_BITS-1:0] res_t;
  typedef logic signed [STEP_BITS:0] wide_t;

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int SCALED_BITS = ACC_FRAC + $clog2(GAIN_RES_SCALE + 1);

  typedef logic [ACC_FRAC-1:0] fraction_t;

  function automatic res_t residue(fraction_t fraction);
    logic [SCALED_BITS-1:0] scaled;
    if (GAIN) begin
      scaled = SCALED_BITS'(fraction) * SCALED_BITS'(GAIN_RES_SCALE);
      return res_t'(scaled >> GAIN_RES_SHIFT);
    end
    return res_t'({1'b0, fraction[OFS_RES_LSB+:OFS_RES_WIDTH]});
  endfunction

  function automatic acc_t load(trim_t trim, res_t res);
    wide_t value;
    if (GAIN) begin
      value = (wide_t'(trim) <<< ACC_FRAC) + wide_t'(res) * wide_t'(GAIN_LOAD_SCALE);
    end else begin
      value = (wide_t'(trim) <<< ACC_FRAC) + (wide_t'(res) <<< OFS_LOAD_SHIFT);
    end
    return clamp_acc(value);
  endfunction

  function automatic trim_t trim_of(acc_t acc);
    return trim_t'(acc >>> ACC_FRAC);
  endfunction

  // ---------------------------------------------------------------------------
  // Update of the slot's interleave
  // ---------------------------------------------------------------------------
  acc_t        [INTERLEAVES-1:0] acc_r;
  acc_t                          acc_old;
  wide_t                         acc_sum;
  acc_t                          acc_new;
  logic                          update;
  logic signed [    TRIM_BITS:0] trim_step;
  logic                          moved;
  res_t                          res_new;

  assign acc_old = acc_r[i_index];
  assign acc_sum = wide_t'(acc_old) - wide_t'(i_step);
  assign acc_new = clamp_acc(acc_sum);
  assign update = i_write && i_live;
  assign trim_step = (TRIM_BITS + 1)'(trim_of(acc_new)) - (TRIM_BITS + 1)'(trim_of(acc_old));
  assign res_new = residue(acc_new[ACC_FRAC-1:0]);
  assign moved = update && (trim_step > (TRIM_BITS + 1)'(1) || trim_step < -(TRIM_BITS + 1)'(1));

  // ---------------------------------------------------------------------------
  // Residue delay
  // ---------------------------------------------------------------------------
  // A residue moves TRIM_LATENCY cycles after its trim code, so that both
  // reach the same words. Soft reset keeps the changes in flight. The line
  // holds the accumulator's fraction, and the residue is formed on the way
  // out to keep the scaling off the update path.
  logic      [TRIM_LATENCY-1:0]                 pending_valid_r;
  logic      [TRIM_LATENCY-1:0][INDEX_BITS-1:0] pending_index_r;
  fraction_t [TRIM_LATENCY-1:0]                 pending_fraction_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_valid_r <= '0;
    end else begin
      pending_valid_r <= {pending_valid_r[TRIM_LATENCY-2:0], update};
    end
  end

  always_ff @(posedge i_clk) begin
    pending_index_r <= {pending_index_r[TRIM_LATENCY-2:0], i_index};
    pending_fraction_r <= {pending_fraction_r[TRIM_LATENCY-2:0], acc_new[ACC_FRAC-1:0]};
  end

  // ---------------------------------------------------------------------------
  // Accumulators and outputs
  // ---------------------------------------------------------------------------
  trim_t [INTERLEAVES-1:0] trim_r;
  res_t  [INTERLEAVES-1:0] res_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r  <= '0;
      trim_r <= '0;
      res_r  <= '0;
    end else if (!i_live) begin
      for (int k = 0; k < INTERLEAVES; k++) begin
        acc_r[k]  <= load(i_trim[k], i_res[k]);
        trim_r[k] <= i_trim[k];
        res_r[k]  <= i_res[k];
      end
    end else begin
      if (update) begin
        acc_r[i_index]  <= acc_new;
        trim_r[i_index] <= trim_of(acc_new);
      end
      if (pending_valid_r[TRIM_LATENCY-1]) begin
        res_r[pending_index_r[TRIM_LATENCY-1]] <= residue(pending_fraction_r[TRIM_LATENCY-1]);
      end
    end
  end

  assign o_trim = i_live ? trim_r : i_trim;
  assign o_res  = i_live ? res_r : i_res;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  localparam logic [INDEX_BITS-1:0] INDEX_LAST = INDEX_BITS'(INTERLEAVES - 1);

  logic saturated_r;
  logic moved_r;
  logic settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      saturated_r <= 1'b0;
    end else begin
      saturated_r <= update && acc_outside(acc_sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst || !i_en) begin
      moved_r   <= 1'b0;
      settled_r <= 1'b0;
    end else if (i_slot) begin
      moved_r <= (i_index != '0 && moved_r) || moved;
      if (i_index == INDEX_LAST) begin
        settled_r <= i_track && !moved_r && !moved;
      end
    end
  end

  assign o_saturated = saturated_r;
  assign o_settled   = settled_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_write_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> i_slot);

  a_live_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_live |-> i_en);

  a_residue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update |-> res_new >= 0 && res_new <= res_t'(GAIN ? 20 : 15));

  a_no_x_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_trim, o_res, o_saturated, o_settled}
  ));
`endif

endmodule
