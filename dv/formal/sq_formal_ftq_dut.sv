// FTQ at the proof size
module sq_formal_ftq_dut
  import sq_pkg::*;
  import sq_formal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        alloc_valid_i,
    input  sq_vaddr_t   alloc_pc_i,
    input  sq_vaddr_t   alloc_next_pc_i,
    input  sq_pred_t    alloc_pred_i,
    output logic        alloc_ready_o,
    output sq_ftq_idx_t alloc_idx_o,

    input logic          s2_valid_i,
    input sq_ftq_idx_t   s2_idx_i,
    input sq_pred_t      s2_pred_i,
    input sq_pred_meta_t s2_meta_i,

    input sq_redirect_t redirect_i,

    input logic           pd_summary_valid_i,
    input sq_ftq_idx_t    pd_summary_idx_i,
    input sq_pd_summary_t pd_summary_i,

    output logic            fetch_valid_o,
    output sq_fetch_block_t fetch_block_o,
    input  logic            fetch_ready_i,

    input  logic            [CommitWidth-1:0] commit_valid_i,
    input  sq_ftq_idx_t                       commit_idx_i,
    output sq_pred_update_t                   update_o,
    output logic                              retire_valid_o,
    output sq_ftq_ptr_t                       retire_ptr_o,

    output sq_ftq_idx_t head_o
);

  sq_ftq #(
      .Cfg(FtqCfg)
  ) u_ftq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (alloc_valid_i),
      .alloc_pc_i        (alloc_pc_i),
      .alloc_next_pc_i   (alloc_next_pc_i),
      .alloc_pred_i      (alloc_pred_i),
      .alloc_ready_o     (alloc_ready_o),
      .alloc_idx_o       (alloc_idx_o),
      .s2_valid_i        (s2_valid_i),
      .s2_idx_i          (s2_idx_i),
      .s2_pred_i         (s2_pred_i),
      .s2_meta_i         (s2_meta_i),
      .redirect_i        (redirect_i),
      .pd_summary_valid_i(pd_summary_valid_i),
      .pd_summary_idx_i  (pd_summary_idx_i),
      .pd_summary_i      (pd_summary_i),
      .fetch_valid_o     (fetch_valid_o),
      .fetch_block_o     (fetch_block_o),
      .fetch_ready_i     (fetch_ready_i),
      .restore_valid_o   (),
      .restore_from_s2_o (),
      .restore_hist_o    (),
      .restore_ras_o     (),
      .restore_bits_o    (),
      .restore_act_o     (),
      .commit_valid_i    (commit_valid_i),
      .commit_idx_i      (commit_idx_i),
      .update_o          (update_o),
      .retire_valid_o    (retire_valid_o),
      .retire_ptr_o      (retire_ptr_o),
      .pc_rd_idx_i       ('0),
      .pc_rd_start_o     (),
      .pc_rd_next_o      (),
      .head_o            (head_o)
  );

endmodule
