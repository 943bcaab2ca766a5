// Behavioural bimodal predictor for the BPU unit test
module sq_bim
  import sq_pkg::*;
  import tb_bpu_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          enable_i,
    input  logic                                                          req_valid_i,
    input  logic                                                          req_kill_i,
    input  sq_vaddr_t                                                     req_pc_i,
    output logic                                                          resp_valid_o,
    output logic            [Cfg.FetchBytes/2-1:0]                        resp_p_o,
    output logic            [Cfg.FetchBytes/2-1:0]                        resp_h_o,
    input  sq_hw_t          [                 1:0]                        resp_offset_i,
    output logic            [                 1:0][BimWriteCountBits-1:0] resp_writes_o,
    input  sq_pred_update_t                                               update_i,
    output logic                                                          drop_o,
    output logic                                                          busy_o,
    output logic                                                          aged_o
);

  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;

  // Write counts of the packet read, chosen by the slot offsets in S1
  logic [MaxFetchHalfwords-1:0][BimWriteCountBits-1:0] resp_counts;

  for (genvar slot = 0; slot < 2; slot++) begin : g_writes
    assign resp_writes_o[slot] = resp_valid_o ? resp_counts[resp_offset_i[slot]] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_o <= 1'b0;
      resp_p_o <= 'x;
      resp_h_o <= 'x;
      busy_o <= 1'b0;
    end else begin
      resp_valid_o <= req_valid_i && !req_kill_i && enable_i && !bim_busy_knob;
      resp_p_o <= 'x;
      resp_h_o <= 'x;
      if (req_valid_i && !req_kill_i && enable_i && !bim_busy_knob) begin
        resp_p_o <= '0;
        resp_h_o <= '0;
        resp_counts <= '0;
        if (bim_w.exists(packet_base(req_pc_i, Cfg.FetchBytes))) begin
          resp_counts <= bim_w[packet_base(req_pc_i, Cfg.FetchBytes)];
        end
        if (bim_p.exists(packet_base(req_pc_i, Cfg.FetchBytes))) begin
          resp_p_o <= Halfwords'(bim_p[packet_base(req_pc_i, Cfg.FetchBytes)]);
        end
        if (bim_h.exists(packet_base(req_pc_i, Cfg.FetchBytes))) begin
          resp_h_o <= Halfwords'(bim_h[packet_base(req_pc_i, Cfg.FetchBytes)]);
        end
      end
      busy_o <= bim_busy_knob;
      if (update_i.valid) bim_updates++;
    end
  end

  assign drop_o = bim_drop_knob;
  assign aged_o = bim_aged_knob;

endmodule
