// Statistical corrector stand-in for the BPU unit test: reads like TAGE and never inverts
module sq_sc
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  enable_i,
    input  logic                                  req_valid_i,
    input  logic                                  req_kill_i,
    input  sq_vaddr_t                             req_pc_i,
    input  sq_hist_cp_t                           req_hist_i,
    output logic                                  resp_valid_o,
    output logic        [1:0][1:0]                resp_dir_o,
    output logic signed [1:0][1:0][ScSumBits-1:0] resp_sum_o,
    output logic        [1:0][1:0][          1:0] resp_invert_o,
    input  sq_pred_update_t                       update_i,
    output logic                                  drop_o,
    output logic                                  busy_o,
    output logic                                  aged_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) resp_valid_o <= 1'b0;
    else resp_valid_o <= req_valid_i && !req_kill_i && enable_i;
  end

  // Every sum agrees with TAGE's direction, so nothing is inverted
  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign resp_dir_o[s] = 2'b10;
    assign resp_sum_o[s][0] = -ScSumBits'(signed'(9'sd1));
    assign resp_sum_o[s][1] = ScSumBits'(1);
  end

  assign resp_invert_o = '0;
  assign drop_o = 1'b0;
  assign busy_o = 1'b0;
  assign aged_o = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{Cfg.FetchBytes, req_pc_i, req_hist_i, update_i};

endmodule
