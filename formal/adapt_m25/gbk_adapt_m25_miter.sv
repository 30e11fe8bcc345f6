// =============================================================================
// gbk_adapt_m25_miter.sv : adaptation engine against its planted copy
// =============================================================================

module gbk_adapt_m25_miter
  import gbk_pkg::*;
  import gbk_regs_pkg::*;
  import gbk_adapt_pkg::*;
#(
    parameter int SYMBOLS  = 16,
    parameter bit HAS_MLSE = 1'b1
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_soft_rst,
    input adapt_cfg_t                  i_cfg,
    input logic                        i_cdr_en,
    input logic                        i_sample_valid,
    input sample_t       [SYMBOLS-1:0] i_sample,
    input logic                        i_dec_valid,
    input dec_t          [SYMBOLS-1:0] i_dec,
    input sample_t       [SYMBOLS-1:0] i_dec_y,
    input dfe_set_t                    i_dec_set,
    input logic                        i_sel_valid,
    input dec_t          [SYMBOLS-1:0] i_sel_dec,
    input sym_set_t                    i_sel_set,
    input coef_set_t                   i_active_set,
    input logic                        i_commit,
    input group_mask_t                 i_commit_mask
);

  // ---------------------------------------------------------------------------
  // Both sides on the same inputs
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic          update;
    group_mask_t   update_mask;
    coef_set_t     update_set;
    adapt_status_t status;
    logic          active;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  gbk_adapt #(
      .SYMBOLS (SYMBOLS),
      .HAS_MLSE(HAS_MLSE)
  ) u_gold (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_soft_rst    (i_soft_rst),
      .i_cfg         (i_cfg),
      .i_cdr_en      (i_cdr_en),
      .i_sample_valid(i_sample_valid),
      .i_sample      (i_sample),
      .i_dec_valid   (i_dec_valid),
      .i_dec         (i_dec),
      .i_dec_y       (i_dec_y),
      .i_dec_set     (i_dec_set),
      .i_sel_valid   (i_sel_valid),
      .i_sel_dec     (i_sel_dec),
      .i_sel_set     (i_sel_set),
      .i_active_set  (i_active_set),
      .i_commit      (i_commit),
      .i_commit_mask (i_commit_mask),
      .o_update      (gold.update),
      .o_update_mask (gold.update_mask),
      .o_update_set  (gold.update_set),
      .o_status      (gold.status),
      .o_active      (gold.active)
  );

  gbk_adapt_m25 #(
      .SYMBOLS (SYMBOLS),
      .HAS_MLSE(HAS_MLSE)
  ) u_gate (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_soft_rst    (i_soft_rst),
      .i_cfg         (i_cfg),
      .i_cdr_en      (i_cdr_en),
      .i_sample_valid(i_sample_valid),
      .i_sample      (i_sample),
      .i_dec_valid   (i_dec_valid),
      .i_dec         (i_dec),
      .i_dec_y       (i_dec_y),
      .i_dec_set     (i_dec_set),
      .i_sel_valid   (i_sel_valid),
      .i_sel_dec     (i_sel_dec),
      .i_sel_set     (i_sel_set),
      .i_active_set  (i_active_set),
      .i_commit      (i_commit),
      .i_commit_mask (i_commit_mask),
      .o_update      (gate.update),
      .o_update_mask (gate.update_mask),
      .o_update_set  (gate.update_set),
      .o_status      (gate.status),
      .o_active      (gate.active)
  );

  // ---------------------------------------------------------------------------
  // Control of the two sides
  // ---------------------------------------------------------------------------
  // The row changes only the age counter, and the rest of the engine reads
  // the age through the signals below alone, so these are compared. Only the
  // control is then in the cone of the assertions, and the two copies of the
  // datapath drop out of the proof.
  typedef struct packed {
    logic busy;
    logic slot;
    logic capture;
    logic at_next;
    logic at_y;
    logic at_sel;
    logic block_valid;
    logic at_settings;
    logic at_candidate;
    logic at_update;
  } control_t;

  control_t gold_control;
  control_t gate_control;

  assign gold_control = '{
          busy: u_gold.busy_r,
          slot: u_gold.slot_r,
          capture: u_gold.capture,
          at_next: u_gold.at_next,
          at_y: u_gold.at_y,
          at_sel: u_gold.at_sel,
          block_valid: u_gold.block_valid,
          at_settings: u_gold.at_settings,
          at_candidate: u_gold.at_candidate,
          at_update: u_gold.at_update
      };
  assign gate_control = '{
          busy: u_gate.busy_r,
          slot: u_gate.slot_r,
          capture: u_gate.capture,
          at_next: u_gate.at_next,
          at_y: u_gate.at_y,
          at_sel: u_gate.at_sel,
          block_valid: u_gate.block_valid,
          at_settings: u_gate.at_settings,
          at_candidate: u_gate.at_candidate,
          at_update: u_gate.at_update
      };

  logic since_equal;
  logic age_equal;

  assign since_equal = u_gold.since_r == u_gate.since_r;
  assign age_equal   = u_gold.age_r == u_gate.age_r;

  // ---------------------------------------------------------------------------
  // Common start
  // ---------------------------------------------------------------------------
  // Both sides start from one arbitrary state, which need not be reachable
  logic start_r = 1'b1;

  always_ff @(posedge i_clk) start_r <= 1'b0;

  always_comb begin
    if (start_r) begin
      m_start_state : assume (gold_control.busy == gate_control.busy
                              && gold_control.slot == gate_control.slot && since_equal && age_equal);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The age of an idle engine is never compared, because it is the one value
  // that the row changes.
  always_comb begin
    a_control_equal : assert (gold_control == gate_control);
    a_since_equal : assert (since_equal);
    if (u_gold.busy_r) a_age_equal_busy : assert (age_equal);
    if (u_gold.block_valid) a_block_equal : assert (u_gold.block == u_gate.block);
  end

endmodule
