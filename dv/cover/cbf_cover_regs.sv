// Cover points of the register file
`ifndef CBF_COVER_REGS_SV
`define CBF_COVER_REGS_SV

module cbf_cover_regs (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_psel,
    input logic i_arm_take,
    input logic i_arm_wait,
    input logic i_arming,
    input logic i_arm_hold,
    input logic i_disarm
);

  apb_after_core_reset :
  cover property (@(posedge i_clk) !i_rst_n ##1 i_rst_n && i_psel);

  // Arming held for a coefficient set
  arm_held_for_coef_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arm_take && i_arm_hold);

  arm_hold_released :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arm_wait && i_arming && !i_arm_hold);

  disarm_while_arm_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arm_wait && i_arming && i_disarm);

endmodule

bind cbf_regs cbf_cover_regs u_cover_regs (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_psel    (i_psel),
    .i_arm_take(arm_take),
    .i_arm_wait(arm_wait_r),
    .i_arming  (i_arming),
    .i_arm_hold(i_arm_hold),
    .i_disarm  (o_disarm)
);

`endif
