// Behavioural main BTB for the BPU unit test: a lookup table with the real array's timing
module sq_btb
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
    output logic                  resp_valid_o,
    output logic                  resp_hit_o,
    output logic            [1:0] resp_way_o,
    output sq_btb_entry_t         resp_entry_o,
    input  sq_pred_update_t       update_i,
    output logic                  drop_o,
    output logic                  busy_o,
    output logic                  aged_o
);

  // Responses outside a hit are unknown, as the SRAM's are
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_o <= 1'b0;
      resp_hit_o <= 1'bx;
      resp_way_o <= 'x;
      resp_entry_o <= 'x;
      busy_o <= 1'b0;
    end else begin
      resp_valid_o <= req_valid_i && !req_kill_i && !btb_busy_knob;
      resp_hit_o   <= 1'bx;
      resp_way_o   <= 'x;
      resp_entry_o <= 'x;
      if (req_valid_i && !req_kill_i && !btb_busy_knob) begin
        resp_hit_o <= enable_i && btb_table.exists(packet_base(req_pc_i, Cfg.FetchBytes));
        if (enable_i && btb_table.exists(packet_base(req_pc_i, Cfg.FetchBytes))) begin
          resp_entry_o <= btb_table[packet_base(req_pc_i, Cfg.FetchBytes)];
          resp_way_o   <= way_of(packet_base(req_pc_i, Cfg.FetchBytes), Cfg.FetchBytes);
        end
      end
      busy_o <= btb_busy_knob;
      if (update_i.valid) btb_updates++;
    end
  end

  assign drop_o = btb_drop_knob;
  assign aged_o = btb_aged_knob;

endmodule
