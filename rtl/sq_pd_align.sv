// Pre-decode (F2) and aligner (F3)
module sq_pd_align
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    localparam int unsigned FetchBits = Cfg.FetchBytes * 8,
    localparam int unsigned DecodeWidth = Cfg.DecodeWidth,
    localparam int unsigned BaseBits = VaddrBits - $clog2(Cfg.FetchBytes)
) (
    input logic clk_i,
    input logic rst_ni,

    // Block in F2
    input  logic                            f2_valid_i,
    input  sq_fetch_block_t                 f2_block_i,
    input  logic            [FetchBits-1:0] f2_data_i,
    input  sq_exc_e                         f2_exc_i,
    output logic                            f2_ready_o,

    // Redirect broadcast and FTQ order
    input sq_redirect_t redirect_i,
    input sq_ftq_idx_t  ftq_head_i,

    // Pre-decode results
    output sq_pd_redirect_t pd_redirect_o,
    output logic            pd_summary_valid_o,
    output sq_ftq_idx_t     pd_summary_idx_o,
    output sq_pd_summary_t  pd_summary_o,

    // Build facts of the block that leaves F2
    output logic          pd_pend_o,
    output sq_hw_t        pd_end_o,
    output logic          pd_trail_valid_o,
    output logic   [15:0] pd_trail_half_o,
    output logic   [ 4:0] pd_count_o,

    // Pending half, seen and set by the micro-op cache
    output logic                       pend_valid_o,
    output logic        [BaseBits-1:0] pend_base_o,
    output sq_ftq_idx_t                pend_next_idx_o,
    input  logic                       pend_set_i,
    input  sq_ftq_idx_t                pend_set_idx_i,
    input  logic        [BaseBits-1:0] pend_set_base_i,
    input  logic                       pend_set_valid_i,
    input  logic        [        15:0] pend_set_half_i,
    input  logic                       pend_set_skip_i,
    input  logic                       pend_clear_i,
    output logic                       pend_skip_o,

    // Instructions to the decoder
    output logic     [DecodeWidth-1:0] inst_valid_o,
    output sq_inst_t [DecodeWidth-1:0] inst_o,
    input  logic                       inst_ready_i
);

  localparam int unsigned Positions = Cfg.FetchBytes / 2 + 1;

  logic blk_valid;
  sq_ftq_idx_t blk_idx;
  logic [Positions-1:0][15:0] blk_half;
  logic [Positions-1:0] blk_mask;
  sq_exc_e blk_exc;

  sq_predecode #(
      .Cfg(Cfg)
  ) u_predecode (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .f2_valid_i        (f2_valid_i),
      .f2_block_i        (f2_block_i),
      .f2_data_i         (f2_data_i),
      .f2_exc_i          (f2_exc_i),
      .f2_ready_i        (f2_ready_o),
      .redirect_i        (redirect_i),
      .ftq_head_i        (ftq_head_i),
      .pd_redirect_o     (pd_redirect_o),
      .pd_summary_valid_o(pd_summary_valid_o),
      .pd_summary_idx_o  (pd_summary_idx_o),
      .pd_summary_o      (pd_summary_o),
      .blk_valid_o       (blk_valid),
      .blk_idx_o         (blk_idx),
      .blk_half_o        (blk_half),
      .blk_mask_o        (blk_mask),
      .blk_exc_o         (blk_exc),
      .blk_pend_o        (pd_pend_o),
      .blk_end_o         (pd_end_o),
      .blk_trail_valid_o (pd_trail_valid_o),
      .blk_trail_half_o  (pd_trail_half_o),
      .blk_count_o       (pd_count_o),
      .pend_valid_o      (pend_valid_o),
      .pend_base_o       (pend_base_o),
      .pend_next_idx_o   (pend_next_idx_o),
      .pend_set_i        (pend_set_i),
      .pend_set_idx_i    (pend_set_idx_i),
      .pend_set_base_i   (pend_set_base_i),
      .pend_set_valid_i  (pend_set_valid_i),
      .pend_set_half_i   (pend_set_half_i),
      .pend_set_skip_i   (pend_set_skip_i),
      .pend_clear_i      (pend_clear_i),
      .pend_skip_o       (pend_skip_o)
  );

  sq_align #(
      .Cfg(Cfg)
  ) u_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .blk_valid_i (blk_valid),
      .blk_idx_i   (blk_idx),
      .blk_half_i  (blk_half),
      .blk_mask_i  (blk_mask),
      .blk_exc_i   (blk_exc),
      .blk_ready_o (f2_ready_o),
      .redirect_i  (redirect_i),
      .ftq_head_i  (ftq_head_i),
      .inst_valid_o(inst_valid_o),
      .inst_o      (inst_o),
      .inst_ready_i(inst_ready_i)
  );

endmodule
