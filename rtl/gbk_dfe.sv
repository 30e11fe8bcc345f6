// =============================================================================
// gbk_dfe.sv : one-tap PAM4 look-ahead DFE
// =============================================================================

module gbk_dfe
  import gbk_pkg::*;
#(
    parameter int SYMBOLS = 128
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_soft_rst,
    input  logic                   i_valid,
    input  sample_t  [SYMBOLS-1:0] i_y,
    input  dfe_set_t               i_set,
    output logic                   o_valid,
    output dec_t     [SYMBOLS-1:0] o_dec
);

  localparam int LATENCY = 4;
  localparam int PREFIX_LEVELS = $clog2(SYMBOLS);
  localparam int EARLY_LEVELS = (PREFIX_LEVELS + 1) / 2;
  localparam int LATE_LEVELS = PREFIX_LEVELS - EARLY_LEVELS;

  logic clear;

  assign clear = !i_rst_n || i_soft_rst;

  // ---------------------------------------------------------------------------
  // Cycle 7: speculative slicers
  // ---------------------------------------------------------------------------
  // Entry j of a symbol's map is its decision if the previous decision is j.
  // The thresholds need not be ordered (programmed thresholds), so the three
  // comparisons are added rather than read as a thermometer code.
  function automatic dec_t slice(sample_t y, thresh_t [THRESHOLDS-1:0] thresh);
    dec_t decision;
    decision = '0;
    for (int i = 0; i < THRESHOLDS; i++) begin
      decision = decision + dec_t'(thresh_t'(y) >= thresh[i]);
    end
    return decision;
  endfunction

  dec_t [SYMBOLS-1:0][LEVELS-1:0] map_nxt;
  dec_t [SYMBOLS-1:0][LEVELS-1:0] map_r;
  logic                           map_valid_r;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      for (int j = 0; j < LEVELS; j++) begin
        map_nxt[n][j] = slice(i_y[n], i_set.spec_thresh[j]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    map_r <= map_nxt;
  end

  // ---------------------------------------------------------------------------
  // Cycles 8 and 9: parallel prefix of the maps
  // ---------------------------------------------------------------------------
  dec_t [SYMBOLS-1:0][LEVELS-1:0] partial_nxt;
  dec_t [SYMBOLS-1:0][LEVELS-1:0] partial_r;
  logic                           partial_valid_r;
  dec_t [SYMBOLS-1:0][LEVELS-1:0] prefix_nxt;
  dec_t [SYMBOLS-1:0][LEVELS-1:0] prefix_r;
  logic                           prefix_valid_r;

  gbk_dfe_prefix #(
      .SYMBOLS    (SYMBOLS),
      .FIRST_LEVEL(0),
      .LEVEL_COUNT(EARLY_LEVELS)
  ) u_prefix_early (
      .i_map(map_r),
      .o_map(partial_nxt)
  );

  always_ff @(posedge i_clk) begin
    partial_r <= partial_nxt;
  end

  gbk_dfe_prefix #(
      .SYMBOLS    (SYMBOLS),
      .FIRST_LEVEL(EARLY_LEVELS),
      .LEVEL_COUNT(LATE_LEVELS)
  ) u_prefix_late (
      .i_map(partial_r),
      .o_map(prefix_nxt)
  );

  always_ff @(posedge i_clk) begin
    prefix_r <= prefix_nxt;
  end

  // ---------------------------------------------------------------------------
  // Cycle 10: resolve with the carried decision
  // ---------------------------------------------------------------------------
  dec_t [SYMBOLS-1:0] dec_nxt;
  dec_t [SYMBOLS-1:0] dec_r;
  logic               dec_valid_r;
  dec_t               carry_nxt;
  dec_t               carry_r;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      dec_nxt[n] = prefix_r[n][carry_r];
    end
  end

  assign carry_nxt = prefix_valid_r ? dec_nxt[SYMBOLS-1] : carry_r;

  always_ff @(posedge i_clk) begin
    dec_r <= dec_nxt;
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline and carry
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (clear) begin
      map_valid_r     <= 1'b0;
      partial_valid_r <= 1'b0;
      prefix_valid_r  <= 1'b0;
      dec_valid_r     <= 1'b0;
      carry_r         <= '0;
    end else begin
      map_valid_r     <= i_valid;
      partial_valid_r <= map_valid_r;
      prefix_valid_r  <= partial_valid_r;
      dec_valid_r     <= prefix_valid_r;
      carry_r         <= carry_nxt;
    end
  end

  assign o_valid = dec_valid_r;
  assign o_dec   = dec_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS >= 8 && SYMBOLS == 2 ** PREFIX_LEVELS)
    else $fatal(1, "gbk_dfe needs a power of two of at least 8 symbols");
  end

  // Input history, cleared by either reset like the pipeline
  logic [LATENCY-1:0] valid_history_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      valid_history_r <= '0;
    end else begin
      valid_history_r <= {valid_history_r[LATENCY-2:0], i_valid};
    end
  end

  // Word captured at the slicers, with its own set
  sample_t  [SYMBOLS-1:0] check_y_r;
  dfe_set_t               check_set_r;

  always_ff @(posedge i_clk) begin
    check_y_r   <= i_y;
    check_set_r <= i_set;
  end

  // Levels and tap travel with the set for other units
  logic unused_set_fields;
  assign unused_set_fields = ^{check_set_r.level, check_set_r.dfe_tap};

  // Slicer maps recomputed in integer arithmetic from the captured word
  logic map_matches;

  always_comb begin
    map_matches = 1'b1;
    for (int n = 0; n < SYMBOLS; n++) begin
      for (int j = 0; j < LEVELS; j++) begin
        int count;
        count = 0;
        for (int i = 0; i < THRESHOLDS; i++) begin
          if (int'(check_y_r[n]) >= int'(check_set_r.spec_thresh[j][i])) count++;
        end
        if (int'(map_r[n][j]) != count) map_matches = 1'b0;
      end
    end
  end

  // Maps kept beside the prefix for the serial check at the resolve stage
  dec_t    [SYMBOLS-1:0][LEVELS-1:0] serial_map_8_r;
  dec_t    [SYMBOLS-1:0][LEVELS-1:0] serial_map_9_r;
  set_id_t                           set_id_8_r;
  set_id_t                           set_id_9_r;
  set_id_t                           set_id_10_r;

  always_ff @(posedge i_clk) begin
    serial_map_8_r <= map_r;
    serial_map_9_r <= serial_map_8_r;
    set_id_8_r     <= check_set_r.set_id;
    set_id_9_r     <= set_id_8_r;
    set_id_10_r    <= set_id_9_r;
  end

  // Serial recursion over the same maps, one symbol after the other
  dec_t [SYMBOLS-1:0] serial_dec;

  always_comb begin
    dec_t previous;
    previous = carry_r;
    for (int n = 0; n < SYMBOLS; n++) begin
      serial_dec[n] = serial_map_9_r[n][previous];
      previous      = serial_dec[n];
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_history_r[LATENCY-1]);

  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  a_no_x_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown({i_y, i_set}));

  a_no_x_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_dec, carry_r}
  ));

  a_slicer_own_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) map_valid_r |-> map_matches)
  else $error("slicer maps differ from set %0d of their word", check_set_r.set_id);

  a_resolve_serial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prefix_valid_r |-> dec_nxt == serial_dec)
  else $error("prefix resolution differs from serial recursion, set %0d", set_id_9_r);

  a_carry_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear && !prefix_valid_r |=> $stable(
      carry_r
  ));

  a_carry_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> carry_r == o_dec[SYMBOLS-1])
  else $error("carry is not the last decision of set %0d", set_id_10_r);

  a_carry_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear |=> carry_r == '0);
`endif

endmodule
