// Shared TLB and page-table walker: answers from the page map as it stood when the request was taken
module sq_tb_walker
  import sq_pkg::*;
  import sq_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sq_priv_e priv_i,
    input sq_satp_mode_e satp_mode_i,
    input sq_asid_t asid_i,

    input logic tlb_req_valid_i,
    input sq_tlb_req_t tlb_req_i,
    output logic tlb_req_ready_o,
    output logic tlb_rsp_valid_o,
    output sq_tlb_rsp_t tlb_rsp_o,

    output longint unsigned requests_o
);

  typedef struct {
    sq_tlb_rsp_t rsp;
    longint unsigned due_cycle;
  } pending_t;

  pending_t pending[$];
  sq_tb_rng rng;
  longint unsigned cycle;
  longint unsigned context_cycle;
  logic stall_q;
  sq_tlb_req_t held_q;
  sq_priv_e priv_q;
  sq_satp_mode_e mode_q;
  sq_asid_t asid_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_tb_setup();
      if (rng == null) rng = new(64'h7a1c + 64'(knobs.seed));
      pending.delete();
      tlb_req_ready_o <= 1'b0;
      tlb_rsp_valid_o <= 1'b0;
      tlb_rsp_o <= '0;
      stall_q <= 1'b0;
      requests_o <= 0;
    end else begin
      cycle++;
      if (priv_i != priv_q || satp_mode_i != mode_q || asid_i != asid_q) context_cycle = cycle;
      priv_q <= priv_i;
      mode_q <= satp_mode_i;
      asid_q <= asid_i;

      if (stall_q && !(tlb_req_valid_i && tlb_req_i == held_q)) begin
        sq_tb_error("TLB request changed or dropped while valid and not ready");
      end
      if (tlb_rsp_valid_o) void'(pending.pop_front());

      if (tlb_req_valid_i && tlb_req_ready_o) begin
        pending_t entry;
        if (pending.size() != 0) sq_tb_error("second TLB request while one is outstanding");
        if (cycle > context_cycle + 2 &&
            (tlb_req_i.priv != priv_i || tlb_req_i.mode != satp_mode_i ||
             tlb_req_i.asid != asid_i)) begin
          sq_tb_error($sformatf(
                      "TLB request context %0d/%0d/%h differs from the ports",
                      tlb_req_i.priv,
                      tlb_req_i.mode,
                      tlb_req_i.asid
                      ));
        end
        if (tlb_req_i.mode == SqSatpSv39 && tlb_req_i.priv != SqPrivM &&
            tlb_req_i.vpn[35:26] != {10{tlb_req_i.vpn[26]}}) begin
          sq_tb_error($sformatf("TLB request for non-canonical Sv39 page %h", tlb_req_i.vpn));
        end
        entry.rsp = pagemap.answer(tlb_req_i);
        entry.due_cycle = cycle + rng.range(1, knobs.tlb_lat_max);
        pending.push_back(entry);
        requests_o <= requests_o + 1;
      end
      stall_q <= tlb_req_valid_i && !tlb_req_ready_o;
      held_q <= tlb_req_i;
      tlb_req_ready_o <= rng.range(0, 99) < knobs.tlb_ready_pct;

      tlb_rsp_valid_o <= 1'b0;
      if (pending.size() > 0 && pending[0].due_cycle <= cycle && !tlb_rsp_valid_o) begin
        tlb_rsp_valid_o <= 1'b1;
        tlb_rsp_o <= pending[0].rsp;
      end
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni && tlb_req_valid_i) sq_tb_error("TLB request valid during reset");
  end

endmodule
