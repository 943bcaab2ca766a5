// MSHRs and AXI read master at the proof size, with the AXI structs split into fields
module sq_formal_mshr_dut
  import sq_pkg::*;
  import sq_formal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [MshrLineBits-1:0] lookup_line_i,
    input  logic [             1:0] lookup_set_i,
    output logic                    match_o,
    output logic [             1:0] match_id_o,
    output logic                    free_o,
    output logic                    free_two_o,
    output logic [             1:0] free_id_o,

    input  logic [MshrLineBits-1:0] probe_line_i,
    input  logic [             1:0] probe_set_i,
    output logic                    probe_match_o,

    input  logic                    alloc_i,
    input  logic                    alloc_prefetch_i,
    input  logic [MshrLineBits-1:0] alloc_line_i,
    input  logic [             1:0] alloc_set_i,
    input  logic [             1:0] alloc_way_i,
    output logic [             3:0] reserved_ways_o,
    input  logic                    merge_i,

    input logic discard_i,
    input logic hold_i,
    input logic redirect_i,

    output logic                    beat_valid_o,
    output logic                    beat_write_o,
    output logic                    beat_index_o,
    output logic [MshrLineBits-1:0] beat_line_o,
    output logic [             1:0] beat_set_o,
    output logic [             1:0] beat_way_o,
    output logic [MshrDataBits-1:0] beat_data_o,

    output logic       done_valid_o,
    output logic [1:0] done_id_o,
    output logic       done_install_o,
    output logic       done_error_o,
    output logic       done_prefetch_o,

    output logic                   ar_valid_o,
    output logic [  AxiIdBits-1:0] ar_id_o,
    output logic [AxiAddrBits-1:0] ar_addr_o,
    output logic [            7:0] ar_len_o,
    input  logic                   ar_ready_i,

    input  logic                    r_valid_i,
    input  logic [   AxiIdBits-1:0] r_id_i,
    input  logic [MshrDataBits-1:0] r_data_i,
    input  logic [             1:0] r_resp_i,
    input  logic                    r_last_i,
    output logic                    r_ready_o
);

  sq_axi_ar_t ar;
  formal_axi_r_t r;

  assign ar_id_o   = ar.id;
  assign ar_addr_o = ar.addr;
  assign ar_len_o  = ar.len;

  always_comb begin
    r = '0;
    r.id = r_id_i;
    r.data = r_data_i;
    r.resp = r_resp_i;
    r.last = r_last_i;
  end

  sq_icache_mshr #(
      .Cfg     (MshrCfg),
      .axi_ar_t(sq_axi_ar_t),
      .axi_r_t (formal_axi_r_t)
  ) u_mshr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_line_i   (lookup_line_i),
      .lookup_set_i    (lookup_set_i),
      .match_o         (match_o),
      .match_id_o      (match_id_o),
      .free_o          (free_o),
      .free_two_o      (free_two_o),
      .free_id_o       (free_id_o),
      .probe_line_i    (probe_line_i),
      .probe_set_i     (probe_set_i),
      .probe_match_o   (probe_match_o),
      .alloc_i         (alloc_i),
      .alloc_prefetch_i(alloc_prefetch_i),
      .alloc_line_i    (alloc_line_i),
      .alloc_set_i     (alloc_set_i),
      .alloc_way_i     (alloc_way_i),
      .reserved_ways_o (reserved_ways_o),
      .merge_i         (merge_i),
      .discard_i       (discard_i),
      .hold_i          (hold_i),
      .redirect_i      (redirect_i),
      .beat_valid_o    (beat_valid_o),
      .beat_write_o    (beat_write_o),
      .beat_index_o    (beat_index_o),
      .beat_line_o     (beat_line_o),
      .beat_set_o      (beat_set_o),
      .beat_way_o      (beat_way_o),
      .beat_data_o     (beat_data_o),
      .done_valid_o    (done_valid_o),
      .done_id_o       (done_id_o),
      .done_install_o  (done_install_o),
      .done_error_o    (done_error_o),
      .done_prefetch_o (done_prefetch_o),
      .axi_ar_valid_o  (ar_valid_o),
      .axi_ar_o        (ar),
      .axi_ar_ready_i  (ar_ready_i),
      .axi_r_valid_i   (r_valid_i),
      .axi_r_i         (r),
      .axi_r_ready_o   (r_ready_o)
  );

endmodule
