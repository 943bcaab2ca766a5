// Squall-IFU, large build
module sq_ifu_large
  import sq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input sq_vaddr_t boot_pc_i,

    // Micro-ops
    output logic [7:0] uop_valid_o,
    output sq_uop_t [7:0] uop_o,
    input logic uop_ready_i,

    // Back-end redirect and commit
    input logic redirect_valid_i,
    input sq_be_redirect_t redirect_i,
    input logic [CommitWidth-1:0] commit_valid_i,
    input sq_ftq_idx_t commit_idx_i,

    // FTQ PC read
    input  sq_ftq_idx_t [CommitWidth-1:0] pc_rd_idx_i,
    output sq_vaddr_t   [CommitWidth-1:0] pc_rd_start_o,
    output sq_vaddr_t   [CommitWidth-1:0] pc_rd_next_o,

    // Fences and context
    input logic fence_i_i,
    input logic sfence_vma_i,
    input sq_priv_e priv_i,
    input sq_satp_mode_e satp_mode_i,
    input sq_asid_t asid_i,

    // Shared TLB
    output logic tlb_req_valid_o,
    output sq_tlb_req_t tlb_req_o,
    input logic tlb_req_ready_i,
    input logic tlb_rsp_valid_i,
    input sq_tlb_rsp_t tlb_rsp_i,

    // AXI4 read master
    output logic axi_ar_valid_o,
    output sq_axi_ar_t axi_ar_o,
    input logic axi_ar_ready_i,
    input logic axi_r_valid_i,
    input sq_axi_r_large_t axi_r_i,
    output logic axi_r_ready_o,

    // Registers
    input logic reg_req_valid_i,
    input sq_reg_req_t reg_req_i,
    output logic reg_rsp_valid_o,
    output sq_reg_rsp_t reg_rsp_o
);

  sq_ifu #(
      .Cfg      (SqLargeCfg),
      .tlb_req_t(sq_tlb_req_t),
      .tlb_rsp_t(sq_tlb_rsp_t),
      .axi_ar_t (sq_axi_ar_t),
      .axi_r_t  (sq_axi_r_large_t),
      .reg_req_t(sq_reg_req_t),
      .reg_rsp_t(sq_reg_rsp_t)
  ) u_ifu (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .boot_pc_i       (boot_pc_i),
      .uop_valid_o     (uop_valid_o),
      .uop_o           (uop_o),
      .uop_ready_i     (uop_ready_i),
      .redirect_valid_i(redirect_valid_i),
      .redirect_i      (redirect_i),
      .commit_valid_i  (commit_valid_i),
      .commit_idx_i    (commit_idx_i),
      .pc_rd_idx_i     (pc_rd_idx_i),
      .pc_rd_start_o   (pc_rd_start_o),
      .pc_rd_next_o    (pc_rd_next_o),
      .fence_i_i       (fence_i_i),
      .sfence_vma_i    (sfence_vma_i),
      .priv_i          (priv_i),
      .satp_mode_i     (satp_mode_i),
      .asid_i          (asid_i),
      .tlb_req_valid_o (tlb_req_valid_o),
      .tlb_req_o       (tlb_req_o),
      .tlb_req_ready_i (tlb_req_ready_i),
      .tlb_rsp_valid_i (tlb_rsp_valid_i),
      .tlb_rsp_i       (tlb_rsp_i),
      .axi_ar_valid_o  (axi_ar_valid_o),
      .axi_ar_o        (axi_ar_o),
      .axi_ar_ready_i  (axi_ar_ready_i),
      .axi_r_valid_i   (axi_r_valid_i),
      .axi_r_i         (axi_r_i),
      .axi_r_ready_o   (axi_r_ready_o),
      .reg_req_valid_i (reg_req_valid_i),
      .reg_req_i       (reg_req_i),
      .reg_rsp_valid_o (reg_rsp_valid_o),
      .reg_rsp_o       (reg_rsp_o)
  );

endmodule
