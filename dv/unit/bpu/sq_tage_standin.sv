// Behavioural TAGE for the BPU unit test: directions per packet from a table, base elsewhere
module sq_tage
  import sq_pkg::*;
  import tb_bpu_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  enable_i,
    input  logic                  req_valid_i,
    input  logic                  req_kill_i,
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

  logic [1:0] provided_q;
  logic [1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_o <= 1'b0;
      busy_o <= 1'b0;
    end else begin
      resp_valid_o <= req_valid_i && !req_kill_i && enable_i && !tage_busy_knob;
      provided_q <= 'x;
      taken_q <= 'x;
      resp_meta_o <= 'x;
      if (req_valid_i && !req_kill_i && enable_i && !tage_busy_knob) begin
        provided_q <= '0;
        taken_q <= '0;
        if (tage_provided.exists(packet_base(req_pc_i, Cfg.FetchBytes))) begin
          provided_q <= tage_provided[packet_base(req_pc_i, Cfg.FetchBytes)];
          taken_q <= tage_taken[packet_base(req_pc_i, Cfg.FetchBytes)];
        end
        resp_meta_o <= tage_meta_of(req_pc_i, req_hist_i);
      end
      busy_o <= tage_busy_knob;
      if (update_i.valid) tage_updates++;
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign resp_taken_o[s] = (resp_valid_o && provided_q[s]) ? taken_q[s] : base_taken_i[s];
  end

  assign drop_o = 1'b0;
  assign aged_o = tage_aged_knob;

endmodule
