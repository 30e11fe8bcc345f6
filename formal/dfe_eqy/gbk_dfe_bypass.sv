// =============================================================================
// gbk_dfe_bypass.sv : DFE datapath with pipeline registers bypassed
// =============================================================================

module gbk_dfe_bypass #(
    parameter int SYMBOLS = 8
) (
    input  wire [SYMBOLS*8-1:0]   i_y,
    // dfe_set_t: set identifier, 12 thresholds, 4 levels and the tap
    input  wire [5+4*3*10+4*8+8-1:0] i_set,
    input  wire [1:0]             i_carry,
    output wire [SYMBOLS*2-1:0]   o_dec,
    output wire [1:0]             o_carry
);

  localparam int MAP_BITS = SYMBOLS * 4 * 2;

  wire [MAP_BITS-1:0] map;
  wire [MAP_BITS-1:0] partial;
  wire [MAP_BITS-1:0] prefix;

  // The eqy script has turned each register of gbk_dfe into a _d output and a
  // _q input (expose -evert-dff). Joining them leaves the datapath without
  // registers, and the carry register stays open as i_carry.
  gbk_dfe u_dfe (
      .i_clk            (1'b0),
      .i_rst_n          (1'b1),
      .i_soft_rst       (1'b0),
      .i_valid          (1'b1),
      .i_y              (i_y),
      .i_set            (i_set),
      .o_valid          (),
      .o_dec            (),
      .map_r_d          (map),
      .map_r_q          (map),
      .map_r_c          (),
      .partial_r_d      (partial),
      .partial_r_q      (partial),
      .partial_r_c      (),
      .prefix_r_d       (prefix),
      .prefix_r_q       (prefix),
      .prefix_r_c       (),
      .prefix_valid_r_d (),
      .prefix_valid_r_q (1'b1),
      .prefix_valid_r_c (),
      .carry_r_d        (o_carry),
      .carry_r_q        (i_carry),
      .carry_r_c        (),
      .dec_r_d          (o_dec),
      .dec_r_q          (),
      .dec_r_c          (),
      .map_valid_r_d    (),
      .map_valid_r_q    (1'b1),
      .map_valid_r_c    (),
      .partial_valid_r_d(),
      .partial_valid_r_q(1'b1),
      .partial_valid_r_c(),
      .dec_valid_r_d    (),
      .dec_valid_r_q    (1'b1),
      .dec_valid_r_c    ()
  );

endmodule
