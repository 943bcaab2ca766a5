// Lint top of TAGE alone in the small build
module tage_lint_small
  import sq_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  enable_i,
    input  logic                  req_valid_i,
    input  sq_vaddr_t             req_pc_i,
    input  sq_hist_cp_t           req_hist_i,
    output logic                  resp_valid_o,
    input  logic            [1:0] base_taken_i,
    output logic            [1:0] resp_taken_o,
    output sq_tage_meta_t         resp_meta_o,
    input  sq_pred_update_t       update_i,
    output logic                  drop_o,
    output logic                  busy_o,
    output logic                  aged_o
);

  sq_tage #(
      .Cfg(SqSmallCfg)
  ) u_tage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (enable_i),
      .req_valid_i (req_valid_i),
      .req_pc_i    (req_pc_i),
      .req_hist_i  (req_hist_i),
      .resp_valid_o(resp_valid_o),
      .base_taken_i(base_taken_i),
      .resp_taken_o(resp_taken_o),
      .resp_meta_o (resp_meta_o),
      .update_i    (update_i),
      .drop_o      (drop_o),
      .busy_o      (busy_o),
      .aged_o      (aged_o)
  );

endmodule
