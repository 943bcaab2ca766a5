// Behavioural indirect predictor for the BPU unit test: one target per packet from a table
module sq_ind
  import sq_pkg::*;
  import tb_bpu_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            enable_i,
    input  logic            req_valid_i,
    input  logic            req_kill_i,
    input  sq_vaddr_t       req_pc_i,
    input  sq_hist_cp_t     req_hist_i,
    output logic            resp_valid_o,
    output logic            resp_hit_o,
    output sq_vaddr_t       resp_target_o,
    output sq_ind_meta_t    resp_meta_o,
    input  sq_pred_update_t update_i,
    output logic            drop_o,
    output logic            busy_o,
    output logic            aged_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_o <= 1'b0;
      resp_hit_o <= 1'b0;
      busy_o <= 1'b0;
    end else begin
      resp_valid_o <= req_valid_i && !req_kill_i && enable_i;
      resp_hit_o <= 1'b0;
      resp_target_o <= 'x;
      resp_meta_o <= 'x;
      if (req_valid_i && !req_kill_i && enable_i) begin
        resp_meta_o <= ind_meta_of(req_pc_i, req_hist_i);
        if (ind_target.exists(packet_base(req_pc_i, Cfg.FetchBytes))) begin
          resp_hit_o <= 1'b1;
          resp_target_o <= ind_target[packet_base(req_pc_i, Cfg.FetchBytes)];
        end
      end
      busy_o <= ind_busy_knob;
      if (update_i.valid) ind_updates++;
    end
  end

  assign drop_o = 1'b0;
  assign aged_o = ind_aged_knob;

endmodule
