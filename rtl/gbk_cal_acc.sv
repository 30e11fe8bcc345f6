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
    input logic i_en,
    input logic i_live,

    // Stored values, the start values
    input trim_t [INTERLEAVES-1:0]               i_trim,
    input logic  [INTERLEAVES-1:0][RES_BITS-1:0] i_res,
    // Write slot of the update pass, and the slot's interleave one cycle ahead
    input logic                                  i_slot,
    input logic                                  i_write,
    input logic  [ INDEX_BITS-1:0]               i_index,
    input logic  [ INDEX_BITS-1:0]               i_index_ahead,
    input step_t                                 i_step,
    input logic  [            1:0]               i_step_limit,

    // Hand write of an interleave, a cycle after the write
    input logic                  i_cancel,
    input logic [INDEX_BITS-1:0] i_cancel_index,

    output trim_t [INTERLEAVES-1:0]               o_trim,
    output logic  [INTERLEAVES-1:0][RES_BITS-1:0] o_res,
    output logic                                  o_saturated,

    // Residue change landing at the end of the cycle
    output logic                  o_land,
    output logic [INDEX_BITS-1:0] o_land_index,
    output logic [  RES_BITS-1:0] o_land_res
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
  localparam int WRITE_COPIES = 4;

  acc_t  [INTERLEAVES-1:0] acc_r;
  acc_t                    acc_ahead_r;
  acc_t  [INTERLEAVES-1:0] acc_view;
  logic                    write_r;
  logic  [ INDEX_BITS-1:0] write_index_r;
  (* keep *)acc_t                    write_acc_r   [WRITE_COPIES];
  acc_t                    acc_old;
  wide_t                   acc_sum;
  acc_t                    acc_new;
  logic                    update;
  logic                    step_high;
  logic                    step_low;
  res_t                    res_new;

  // A step beyond the step range always clamps the accumulator, so the limit
  // flags pick the clamped value beside the subtraction instead of ahead of
  // it, and i_step is only used inside the range.
  assign step_high = i_step_limit[1];
  assign step_low = i_step_limit[0];

  assign acc_old = acc_ahead_r;
  assign acc_sum = wide_t'(acc_old) - wide_t'(i_step);
  assign acc_new = step_high ? ACC_MIN : step_low ? ACC_MAX : clamp_acc(acc_sum);
  assign update = i_write && i_live;
  assign res_new = residue(acc_new[ACC_FRAC-1:0]);


  // ---------------------------------------------------------------------------
  // Accumulator read ahead
  // ---------------------------------------------------------------------------
  // The slot's accumulator is read a cycle ahead, so that the 64-way select
  // stays off the update. The register takes the value that the slot will
  // see in the next cycle, with loads and the write in flight applied. The
  // update in this cycle never belongs to that interleave, because the pass
  // takes a new interleave in every slot. While the loop is not live
  // the register takes the accumulator as loaded a cycle earlier. That is
  // the value the first live cycle needs, because the register file owns
  // the stored values from the first of the two enabled cycles before it,
  // and the loop goes live only after its last residue change has landed
  // at least a cycle earlier.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_ahead_r <= '0;
    end else if (!i_live) begin
      acc_ahead_r <= acc_r[i_index_ahead];
    end else begin
      acc_ahead_r <= acc_view[i_index_ahead];
    end
  end

  // ---------------------------------------------------------------------------
  // Residue delay
  // ---------------------------------------------------------------------------
  // A residue moves TRIM_LATENCY cycles after its trim code reaches the port,
  // so that both reach the same words. The register file adds a cycle
  // between this module's trim code and the port, so the line is one stage
  // longer than TRIM_LATENCY. The line holds the accumulator's fraction, and
  // the residue is formed on the way out to keep the scaling off the update
  // path.
  //
  // A change lands in its own cycle whether or not the loop is still live,
  // and the register file stores it once the loop no longer drives the
  // residues. Soft reset keeps the changes in flight. A hand write removes
  // the changes of its interleave a cycle late, and the register file drops
  // one that lands in the write's own cycle.
  localparam int LAST = RES_DELAY - 1;

  logic      [RES_DELAY-1:0]                 pending_valid_r;
  logic      [RES_DELAY-1:0][INDEX_BITS-1:0] pending_index_r;
  fraction_t [RES_DELAY-1:0]                 pending_fraction_r;
  logic      [RES_DELAY-1:0]                 cancelled;
  logic      [RES_DELAY-1:0]                 pending_kept;
  logic                                      land;
  res_t                                      land_res;

  always_comb begin
    for (int stage = 0; stage < RES_DELAY; stage++) begin
      cancelled[stage] = i_cancel && pending_index_r[stage] == i_cancel_index;
    end
  end

  assign pending_kept = pending_valid_r & ~cancelled;
  assign land = pending_kept[LAST];
  assign land_res = residue(pending_fraction_r[LAST]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_valid_r <= '0;
    end else begin
      pending_valid_r <= {pending_kept[LAST-1:0], update};
    end
  end

  always_ff @(posedge i_clk) begin
    pending_index_r <= {pending_index_r[LAST-1:0], i_index};
    pending_fraction_r <= {pending_fraction_r[LAST-1:0], acc_new[ACC_FRAC-1:0]};
  end

  assign o_land       = land;
  assign o_land_index = pending_index_r[LAST];
  assign o_land_res   = land_res;

  // ---------------------------------------------------------------------------
  // Accumulators and outputs
  // ---------------------------------------------------------------------------
  trim_t [INTERLEAVES-1:0] trim_r;
  trim_t [INTERLEAVES-1:0] trim_view;
  res_t  [INTERLEAVES-1:0] res_r;
  logic                    live_r;
  logic                    en_r;
  logic                    driving;

  // The outputs stay on the accumulator for the cycle after the last live
  // one. An update or residue written at the end of that live cycle reaches
  // the register file this way, which stores the outputs of that cycle.
  // The select is taken from registers alone. In a cycle after an enabled
  // cycle that was not live, the accumulator registers hold the stored
  // values, so showing them is the same as showing the stored values.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      en_r   <= 1'b0;
    end else begin
      live_r <= i_live;
      en_r   <= i_en;
    end
  end

  assign driving = en_r || live_r;

  // The update is written into acc_r and trim_r a cycle late, and the views
  // show it in its own cycle, so that the update's result drives a few
  // registers instead of every interleave's. The result is held in equal
  // copies, each writing a slice of the interleaves, because one register
  // would again load its bits with every interleave. keep stops synthesis
  // from joining the copies back into one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
    end else begin
      write_r <= update;
    end
  end

  always_ff @(posedge i_clk) begin
    write_index_r <= i_index;
    for (int copy = 0; copy < WRITE_COPIES; copy++) begin
      write_acc_r[copy] <= acc_new;
    end
  end

  always_comb begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      if (write_r && write_index_r == INDEX_BITS'(k)) begin
        acc_view[k]  = write_acc_r[k%WRITE_COPIES];
        trim_view[k] = trim_of(write_acc_r[k%WRITE_COPIES]);
      end else begin
        acc_view[k]  = acc_r[k];
        trim_view[k] = trim_r[k];
      end
    end
  end

  // A load takes the residue that lands in the same cycle, so that a loop
  // going live finds the pair in force in its accumulators
  res_t [INTERLEAVES-1:0] res_next;

  always_comb begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      res_next[k] = land && pending_index_r[LAST] == INDEX_BITS'(k) ? land_res : o_res[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r  <= '0;
      trim_r <= '0;
      res_r  <= '0;
    end else begin
      res_r <= res_next;
      if (!i_live) begin
        for (int k = 0; k < INTERLEAVES; k++) begin
          acc_r[k]  <= load(o_trim[k], res_next[k]);
          trim_r[k] <= o_trim[k];
        end
      end else begin
        acc_r  <= acc_view;
        trim_r <= trim_view;
      end
    end
  end

  assign o_trim = driving ? trim_view : i_trim;
  assign o_res  = driving ? res_r : i_res;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  logic saturated_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      saturated_r <= 1'b0;
    end else begin
      saturated_r <= update && (step_high || step_low || acc_outside(acc_sum));
    end
  end

  assign o_saturated = saturated_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_write_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> i_slot);

  a_live_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_live |-> i_en);

  // The read ahead holds no bypass for the interleave being updated
  a_ahead_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update |-> i_index != i_index_ahead);

  a_residue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update |-> res_new >= 0 && res_new <= res_t'(GAIN ? 20 : 15));

  a_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_live && $past(
      i_index_ahead
  ) == i_index |-> acc_old == acc_view[i_index]);

  a_no_x_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_trim, o_res, o_saturated, o_land}
  ));

  // Hand writes are ignored while the loop is enabled, so a cancel never
  // meets a live loop
  a_cancel_not_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cancel |-> !i_live);

  // A loop goes live with its residue line empty and no change landed in
  // the cycle before, so the read-ahead register saw every landing
  a_live_after_landing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_live && !live_r |-> pending_valid_r == '0 && !$past(
      land
  ));

  // While the loop is live, every interleave without a change in flight has
  // the trim code on its port (i_trim) and the residue in force that its
  // accumulator gives. An interleave loaded and not updated since may hold a
  // hand-written residue outside the range, so it matches its load instead.
  logic [INTERLEAVES-1:0] in_flight;
  logic [INTERLEAVES-1:0] in_force;

  always_comb begin
    for (int k = 0; k < INTERLEAVES; k++) begin
      in_flight[k] = write_r && write_index_r == INDEX_BITS'(k);
      for (int stage = 0; stage < RES_DELAY; stage++) begin
        if (pending_valid_r[stage] && pending_index_r[stage] == INDEX_BITS'(k)) begin
          in_flight[k] = 1'b1;
        end
      end
      in_force[k] = (i_trim[k] == trim_of(acc_r[k]) && o_res[k] ==
                     residue(acc_r[k][ACC_FRAC-1:0])) || acc_r[k] == load(i_trim[k], o_res[k]);
    end
  end

  a_live_in_force :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_live |-> &(in_flight | in_force));
`endif

endmodule
