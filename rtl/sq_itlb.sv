// Instruction TLB with its port to the shared TLB.
// Entries are fully associative flops searched in F0 (or by a block that waits in F1), each tagged
// with the effective translation mode, a machine-mode bit, the ASID and the global bit. A miss
// sends one request at a time to the shared TLB. A request that is outstanding across sfence.vma or
// any change of privilege, satp mode or ASID is stale. Its response is dropped and the waiting
// block asks again.
module sq_itlb
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    parameter type tlb_req_t = sq_tlb_req_t,
    parameter type tlb_rsp_t = sq_tlb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Context
    input logic sfence_vma_i,
    input sq_priv_e priv_i,
    input sq_satp_mode_e satp_mode_i,
    input sq_asid_t asid_i,

    // Search
    input  sq_vaddr_t     search_pc_i,
    output logic          search_hit_o,
    output sq_ppn_t       search_ppn_o,
    output sq_exc_e       search_exc_o,
    output sq_page_size_e search_size_o,

    // Miss of the block in F1
    input  logic    miss_valid_i,
    input  sq_vpn_t miss_vpn_i,
    output logic    fault_valid_o,
    output sq_exc_e fault_exc_o,

    // Shared TLB
    output logic     tlb_req_valid_o,
    output tlb_req_t tlb_req_o,
    input  logic     tlb_req_ready_i,
    input  logic     tlb_rsp_valid_i,
    input  tlb_rsp_t tlb_rsp_i
);

  localparam int unsigned Entries = Cfg.ItlbEntries;
  localparam int unsigned EntryBits = $clog2(Entries);
  localparam int unsigned LevelBits = 9;

  // Effective translation mode, as stored in an entry
  typedef enum logic [1:0] {
    ModeBare = 2'd0,
    ModeSv39 = 2'd1,
    ModeSv48 = 2'd2
  } mode_e;

  function automatic mode_e mode_code(input sq_satp_mode_e mode);
    unique case (mode)
      SqSatpSv39: return ModeSv39;
      SqSatpSv48: return ModeSv48;
      default: return ModeBare;
    endcase
  endfunction

  // Page number of the address, keeping the untranslated low levels of a large page
  function automatic sq_ppn_t merge_ppn(input sq_ppn_t ppn, input logic [3*LevelBits-1:0] vpn,
                                        input sq_page_size_e size);
    sq_ppn_t result;
    result = ppn;
    if (size != SqPage4K) result[LevelBits-1:0] = vpn[LevelBits-1:0];
    if (size == SqPage1G || size == SqPage512G)
      result[2*LevelBits-1:LevelBits] = vpn[2*LevelBits-1:LevelBits];
    if (size == SqPage512G) result[3*LevelBits-1:2*LevelBits] = vpn[3*LevelBits-1:2*LevelBits];
    return result;
  endfunction

  function automatic logic vpn_covers(input sq_vpn_t tag, input sq_vpn_t vpn,
                                      input sq_page_size_e size);
    logic match;
    match = tag[VpnBits-1:3*LevelBits] == vpn[VpnBits-1:3*LevelBits];
    if (size != SqPage512G)
      match &= tag[3*LevelBits-1:2*LevelBits] == vpn[3*LevelBits-1:2*LevelBits];
    if (size == SqPage4K || size == SqPage2M)
      match &= tag[2*LevelBits-1:LevelBits] == vpn[2*LevelBits-1:LevelBits];
    if (size == SqPage4K) match &= tag[LevelBits-1:0] == vpn[LevelBits-1:0];
    return match;
  endfunction

  // Execute permission: U needs a user page, S a supervisor page, Bare only the PMP
  function automatic sq_exc_e permission(input logic x, input logic u, input logic pmp_x,
                                         input sq_priv_e priv, input logic bare);
    if (!bare && (!x || (priv == SqPrivU && !u) || (priv != SqPrivU && u))) return SqExcPageFault;
    if (!pmp_x) return SqExcAccessFault;
    return SqExcNone;
  endfunction

  // Current context
  mode_e cur_mode;
  logic  cur_machine;
  logic  cur_bare;

  assign cur_machine = priv_i == SqPrivM;
  assign cur_mode = cur_machine ? ModeBare : mode_code(satp_mode_i);
  assign cur_bare = cur_mode == ModeBare;

  // Entries
  logic [Entries-1:0] valid_q;
  sq_vpn_t vpn_q[Entries];
  sq_ppn_t ppn_q[Entries];
  sq_page_size_e size_q[Entries];
  sq_asid_t asid_q[Entries];
  logic [Entries-1:0] global_q;
  logic [Entries-1:0] x_q;
  logic [Entries-1:0] u_q;
  logic [Entries-1:0] pmp_x_q;
  mode_e mode_q[Entries];
  logic [Entries-1:0] machine_q;
  logic [EntryBits-1:0] victim_q;

  // Search
  sq_vpn_t search_vpn;
  logic [Entries-1:0] hit_vec;
  sq_ppn_t hit_ppn;
  sq_page_size_e hit_size;
  logic hit_x;
  logic hit_u;
  logic hit_pmp_x;
  logic noncanonical;

  logic unused_page_offset;

  assign search_vpn = search_pc_i[VaddrBits-1:PageBits];
  assign unused_page_offset = ^search_pc_i[PageBits-1:0];

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      hit_vec[e] = valid_q[e] && mode_q[e] == cur_mode && machine_q[e] == cur_machine &&
          (global_q[e] || asid_q[e] == asid_i) && vpn_covers(vpn_q[e], search_vpn, size_q[e]);
    end
  end

  always_comb begin
    logic [1:0] size_bits;
    hit_ppn = '0;
    size_bits = '0;
    hit_x = 1'b0;
    hit_u = 1'b0;
    hit_pmp_x = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      hit_ppn |= hit_vec[e] ? ppn_q[e] : '0;
      size_bits |= hit_vec[e] ? size_q[e] : 2'b00;
      hit_x |= hit_vec[e] && x_q[e];
      hit_u |= hit_vec[e] && u_q[e];
      hit_pmp_x |= hit_vec[e] && pmp_x_q[e];
    end
    hit_size = sq_page_size_e'(size_bits);
  end

  // Sv39 needs bits 47:38 to agree; Sv48 and Bare use all 48 bits
  assign noncanonical = cur_mode == ModeSv39 &&
      search_pc_i[VaddrBits-1:38] != {(VaddrBits - 38) {search_pc_i[38]}};

  assign search_hit_o = noncanonical || |hit_vec;
  assign search_ppn_o = merge_ppn(hit_ppn, search_vpn[3*LevelBits-1:0], hit_size);
  assign search_size_o = hit_size;
  assign search_exc_o = noncanonical ? SqExcPageFault : (|hit_vec ? permission(
      hit_x, hit_u, hit_pmp_x, priv_i, cur_bare
  ) : SqExcNone);

  // Shared TLB port
  logic req_valid_q;
  logic outstanding_q;
  logic stale_q;
  tlb_req_t req_q;
  sq_priv_e priv_q;
  sq_satp_mode_e satp_mode_q;
  sq_asid_t asid_prev_q;
  logic context_change;
  logic stale;
  logic busy;
  logic issue;
  logic response;
  logic install;
  logic rsp_fault;

  assign context_change = priv_i != priv_q || satp_mode_i != satp_mode_q || asid_i != asid_prev_q;
  assign stale = stale_q || sfence_vma_i || context_change;
  assign busy = req_valid_q || outstanding_q;
  assign issue = miss_valid_i && !busy;
  assign response = outstanding_q && tlb_rsp_valid_i;
  assign rsp_fault = tlb_rsp_i.page_fault || tlb_rsp_i.access_fault;
  assign install = response && !stale && !rsp_fault;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q <= SqPrivM;
      satp_mode_q <= SqSatpBare;
      asid_prev_q <= '0;
    end else begin
      priv_q <= priv_i;
      satp_mode_q <= satp_mode_i;
      asid_prev_q <= asid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      outstanding_q <= 1'b0;
      stale_q <= 1'b0;
    end else begin
      if (issue) begin
        req_valid_q <= 1'b1;
        stale_q <= 1'b0;
      end else if (busy) begin
        stale_q <= stale;
      end

      if (req_valid_q && tlb_req_ready_i) begin
        req_valid_q   <= 1'b0;
        outstanding_q <= 1'b1;
      end

      if (response) outstanding_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      req_q.vpn  <= miss_vpn_i;
      req_q.asid <= asid_i;
      req_q.mode <= cur_bare ? SqSatpBare : satp_mode_i;
      req_q.priv <= priv_i;
    end
  end

  assign tlb_req_valid_o = req_valid_q;
  assign tlb_req_o = req_q;

  // Faults are never installed, so the waiting block takes them from the response
  assign fault_valid_o = response && !stale && rsp_fault && miss_valid_i && req_q.vpn == miss_vpn_i;
  assign fault_exc_o = tlb_rsp_i.page_fault ? SqExcPageFault : SqExcAccessFault;

  // Fill and flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else if (sfence_vma_i) begin
      valid_q <= '0;
    end else if (install) begin
      valid_q[victim_q] <= 1'b1;
      victim_q <= (victim_q == EntryBits'(Entries - 1)) ? '0 : victim_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install) begin
      vpn_q[victim_q] <= req_q.vpn;
      ppn_q[victim_q] <= tlb_rsp_i.ppn;
      size_q[victim_q] <= tlb_rsp_i.size;
      asid_q[victim_q] <= req_q.asid;
      global_q[victim_q] <= tlb_rsp_i.g || req_q.mode == SqSatpBare;
      x_q[victim_q] <= tlb_rsp_i.x;
      u_q[victim_q] <= tlb_rsp_i.u;
      pmp_x_q[victim_q] <= tlb_rsp_i.pmp_x;
      mode_q[victim_q] <= mode_code(req_q.mode);
      machine_q[victim_q] <= req_q.priv == SqPrivM;
    end
  end

  // Assertions
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tlb_req_valid_o && !tlb_req_ready_i |=> tlb_req_valid_o && $stable(
      tlb_req_o
  ))
  else $error("%m: TLB request changed before it was accepted");

  a_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(req_valid_q && outstanding_q))
  else $error("%m: second TLB request while one is outstanding");

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tlb_rsp_valid_i |-> outstanding_q)
  else $error("%m: TLB response without an outstanding request");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {tlb_req_valid_o, search_hit_o, fault_valid_o}
  ))
  else $error("%m: unknown valid");

endmodule
