// Return stack at the proof size
module sq_formal_ras_dut
  import sq_pkg::*;
  import sq_formal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic       top_valid_o,
    output sq_vaddr_t  top_o,
    output sq_ras_cp_t cur_o,

    input logic        s0_fire_i,
    input sq_ras_act_t s0_act_i,

    input logic        restore_i,
    input sq_ras_cp_t  restore_cp_i,
    input sq_ras_act_t restore_act_i
);

  sq_ras #(
      .Cfg(RasCfg)
  ) u_ras (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .top_valid_o  (top_valid_o),
      .top_o        (top_o),
      .cur_o        (cur_o),
      .s0_fire_i    (s0_fire_i),
      .s0_act_i     (s0_act_i),
      .restore_i    (restore_i),
      .restore_cp_i (restore_cp_i),
      .restore_act_i(restore_act_i),
      .cancel_i     (1'b0)
  );

endmodule
