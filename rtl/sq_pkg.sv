// Squall-IFU shared configuration, micro-op and inter-unit types
package sq_pkg;

  // Address and index widths shared by both builds
  localparam int unsigned VaddrBits = 48;
  localparam int unsigned PaddrBits = 56;
  localparam int unsigned PageBits = 12;
  localparam int unsigned VpnBits = VaddrBits - PageBits;
  localparam int unsigned PpnBits = PaddrBits - PageBits;
  localparam int unsigned AsidBits = 16;
  localparam int unsigned FtqIdxBits = 6;
  localparam int unsigned CommitWidth = 2;
  localparam int unsigned OffsetBits = 5;
  localparam int unsigned HwBits = 4;
  localparam int unsigned MaxFetchHalfwords = 16;
  localparam int unsigned TargetLoBits = 20;
  localparam int unsigned AxiIdBits = 2;
  localparam int unsigned AxiAddrBits = PaddrBits;
  localparam int unsigned RegAddrBits = 12;
  localparam int unsigned RegDataBits = 64;
  localparam int unsigned UbtbTagBits = 16;
  localparam int unsigned BtbTagBits = 12;
  localparam int unsigned MaxTageTables = 6;
  localparam int unsigned MaxTageIdxBits = 10;
  localparam int unsigned TageTagBits = 12;
  localparam int unsigned TageCtrBits = 3;
  localparam int unsigned GhistPtrBits = 10;
  localparam int unsigned IndTables = 3;
  localparam int unsigned IndTagBits = 10;
  localparam int unsigned IndCtrBits = 2;
  localparam int unsigned RasPtrBits = 5;
  localparam int unsigned TageAgeBits = 14;
  localparam int unsigned BimWriteCountBits = 3;
  localparam int unsigned MaxLoopEntries = 32;
  localparam int unsigned LoopEntryBits = 5;
  localparam int unsigned LoopTagBits = 12;
  localparam int unsigned LoopCountBits = 10;
  localparam int unsigned LoopConfBits = 2;
  localparam int unsigned LoopAgeBits = 3;
  localparam int unsigned ScTables = 3;
  localparam int unsigned ScCtrBits = 6;
  localparam int unsigned ScSumBits = 9;
  localparam int unsigned ScThresholdBits = 8;
  localparam int unsigned ScTcBits = 6;

  // Build configuration
  typedef struct packed {
    int unsigned FetchBytes;
    int unsigned DecodeWidth;
    int unsigned UbtbEntries;
    int unsigned BtbSets;
    int unsigned BtbWays;
    int unsigned BimRows;
    int unsigned TageTables;
    int unsigned TageRows;
    logic [MaxTageTables-1:0][15:0] TageHist;
    logic [IndTables-1:0][3:0] IndHistTable;
    int unsigned IndirectEntries;
    int unsigned RasEntries;
    int unsigned GhistBits;
    int unsigned ItlbEntries;
    int unsigned IcacheBytes;
    int unsigned IcacheWays;
    int unsigned IcacheLineBytes;
    int unsigned MshrCount;
    int unsigned AxiDataBits;
    int unsigned FtqEntries;
    int unsigned UopCacheLines;
    int unsigned UopqEntries;
    int unsigned PredBanks;
    int unsigned UpdQueueDepth;
    int unsigned UpdMaxWait;
    int unsigned LoopEntries;
    int unsigned ScRows;
  } sq_cfg_t;

  localparam sq_cfg_t SqLargeCfg = '{
      FetchBytes: 32,
      DecodeWidth: 8,
      UbtbEntries: 32,
      BtbSets: 1024,
      BtbWays: 4,
      BimRows: 512,
      TageTables: 6,
      TageRows: 1024,
      TageHist: {16'd640, 16'd266, 16'd111, 16'd46, 16'd19, 16'd8},
      IndHistTable: {4'd5, 4'd3, 4'd1},
      IndirectEntries: 256,
      RasEntries: 32,
      GhistBits: 1024,
      ItlbEntries: 32,
      IcacheBytes: 65536,
      IcacheWays: 4,
      IcacheLineBytes: 64,
      MshrCount: 4,
      AxiDataBits: 256,
      FtqEntries: 48,
      UopCacheLines: 256,
      UopqEntries: 40,
      PredBanks: 4,
      UpdQueueDepth: 4,
      UpdMaxWait: 8,
      LoopEntries: 32,
      ScRows: 64
  };

  localparam sq_cfg_t SqSmallCfg = '{
      FetchBytes: 16,
      DecodeWidth: 4,
      UbtbEntries: 16,
      BtbSets: 256,
      BtbWays: 4,
      BimRows: 512,
      TageTables: 4,
      TageRows: 512,
      TageHist: {16'd0, 16'd0, 16'd128, 16'd51, 16'd20, 16'd4},
      IndHistTable: {4'd3, 4'd2, 4'd1},
      IndirectEntries: 128,
      RasEntries: 16,
      GhistBits: 256,
      ItlbEntries: 16,
      IcacheBytes: 32768,
      IcacheWays: 4,
      IcacheLineBytes: 64,
      MshrCount: 4,
      AxiDataBits: 128,
      FtqEntries: 32,
      UopCacheLines: 128,
      UopqEntries: 20,
      PredBanks: 4,
      UpdQueueDepth: 4,
      UpdMaxWait: 8,
      LoopEntries: 16,
      ScRows: 16
  };

  // Basic types
  typedef logic [VaddrBits-1:0] sq_vaddr_t;
  typedef logic [PaddrBits-1:0] sq_paddr_t;
  typedef logic [VpnBits-1:0] sq_vpn_t;
  typedef logic [PpnBits-1:0] sq_ppn_t;
  typedef logic [AsidBits-1:0] sq_asid_t;
  typedef logic [FtqIdxBits-1:0] sq_ftq_idx_t;
  typedef logic signed [OffsetBits-1:0] sq_offset_t;
  typedef logic [HwBits-1:0] sq_hw_t;

  // FTQ index with its wrap bit, for age compares between blocks in flight
  typedef struct packed {
    logic phase;
    sq_ftq_idx_t idx;
  } sq_ftq_ptr_t;

  // Privilege and translation context
  typedef enum logic [1:0] {
    SqPrivU = 2'd0,
    SqPrivS = 2'd1,
    SqPrivM = 2'd3
  } sq_priv_e;

  typedef enum logic [3:0] {
    SqSatpBare = 4'd0,
    SqSatpSv39 = 4'd8,
    SqSatpSv48 = 4'd9
  } sq_satp_mode_e;

  typedef enum logic [1:0] {
    SqPage4K   = 2'd0,
    SqPage2M   = 2'd1,
    SqPage1G   = 2'd2,
    SqPage512G = 2'd3
  } sq_page_size_e;

  // Control-flow instruction kinds, as the BTB and pre-decode record them
  typedef enum logic [2:0] {
    SqCfiNone = 3'd0,
    SqCfiBranch = 3'd1,
    SqCfiJump = 3'd2,
    SqCfiCall = 3'd3,
    SqCfiRet = 3'd4,
    SqCfiInd = 3'd5,
    SqCfiIndCall = 3'd6,
    SqCfiRetCall = 3'd7
  } sq_cfi_e;

  // Upper bits of a stored target relative to the start PC of the block that holds it
  typedef enum logic [1:0] {
    SqCarrySame = 2'd0,
    SqCarryInc  = 2'd1,
    SqCarryDec  = 2'd2
  } sq_carry_e;

  // Fetch exceptions carried by instructions and micro-ops
  typedef enum logic [1:0] {
    SqExcNone = 2'd0,
    SqExcPageFault = 2'd1,
    SqExcAccessFault = 2'd2,
    SqExcIllegal = 2'd3
  } sq_exc_e;

  // Redirects
  typedef enum logic [1:0] {
    SqRedirMispredict = 2'd0,
    SqRedirReplay = 2'd1,
    SqRedirTrap = 2'd2,
    SqRedirRestart = 2'd3
  } sq_redir_kind_e;

  typedef enum logic [1:0] {
    SqSrcNone = 2'd0,
    SqSrcBackend = 2'd1,
    SqSrcPredecode = 2'd2,
    SqSrcOverride = 2'd3
  } sq_redir_src_e;

  // Back-end redirect port
  typedef struct packed {
    sq_redir_kind_e kind;
    sq_ftq_idx_t ftq_idx;
    sq_offset_t offset;
    logic taken;
    sq_vaddr_t target;
  } sq_be_redirect_t;

  // One branch slot of a block prediction; offset is the CFI's last halfword
  typedef struct packed {
    logic valid;
    sq_hw_t offset;
    sq_cfi_e kind;
  } sq_br_slot_t;

  // Block prediction as S0 or S2 produce it. A conditional slot behind a taken end that the
  // arrays predict taken is kept apart, so that pre-decode can end the block there when the taken
  // end turns out to be a false hit.
  typedef struct packed {
    logic taken;
    sq_hw_t end_offset;
    sq_br_slot_t [1:0] slots;
    logic behind_taken;
    sq_hw_t behind_offset;
  } sq_pred_t;

  // Block handed from the FTQ to F0
  typedef struct packed {
    sq_ftq_idx_t ftq_idx;
    sq_vaddr_t start_pc;
    sq_vaddr_t next_pc;
    sq_pred_t pred;
  } sq_fetch_block_t;

  // Redirect as the arbiter broadcasts it to the FTQ and fetch pipeline. On an override, keep
  // says that the named block is in F2 and goes on there with the final prediction.
  typedef struct packed {
    logic valid;
    sq_redir_src_e src;
    sq_redir_kind_e kind;
    sq_ftq_idx_t ftq_idx;
    sq_offset_t offset;
    logic taken;
    sq_vaddr_t target;
    logic keep;
  } sq_redirect_t;

  // Pre-decode summary of a block
  typedef struct packed {
    logic valid;
    sq_hw_t offset;
    sq_cfi_e kind;
    logic [TargetLoBits-1:0] target_lo;
    sq_carry_e carry;
  } sq_pd_cfi_t;

  typedef struct packed {
    sq_pd_cfi_t [1:0] cfi;
    logic third;
  } sq_pd_summary_t;

  // Pre-decode redirect request from F2
  typedef struct packed {
    logic valid;
    sq_ftq_idx_t ftq_idx;
    logic taken;
    sq_hw_t end_offset;
    sq_vaddr_t target;
  } sq_pd_redirect_t;

  // Instruction handed from the aligner to the decoder
  typedef struct packed {
    sq_ftq_idx_t ftq_idx;
    sq_offset_t offset;
    logic rvc;
    logic rvc_illegal;
    logic [31:0] bits;
    sq_exc_e exc;
    logic exc_upper;
  } sq_inst_t;

  // Micro-op classes
  typedef enum logic [4:0] {
    SqUopAlu = 5'd0,
    SqUopMul = 5'd1,
    SqUopDiv = 5'd2,
    SqUopBranch = 5'd3,
    SqUopJal = 5'd4,
    SqUopJalr = 5'd5,
    SqUopLoad = 5'd6,
    SqUopStore = 5'd7,
    SqUopAmo = 5'd8,
    SqUopFence = 5'd9,
    SqUopFenceI = 5'd10,
    SqUopCsr = 5'd11,
    SqUopSystem = 5'd12,
    SqUopFpLoad = 5'd13,
    SqUopFpStore = 5'd14,
    SqUopFp = 5'd15,
    SqUopFpFma = 5'd16,
    SqUopFusedLi = 5'd17,
    SqUopFusedCall = 5'd18,
    SqUopException = 5'd19
  } sq_uop_class_e;

  // Micro-op on the back-end port
  typedef struct packed {
    sq_ftq_idx_t ftq_idx;
    sq_offset_t offset;
    logic [2:0] len_hw;
    sq_uop_class_e cls;
    logic [31:0] insn;
    logic [31:0] imm;
    logic rd_valid;
    logic rd_fp;
    logic rs1_valid;
    logic rs1_fp;
    logic rs2_valid;
    logic rs2_fp;
    logic rs3_valid;
    sq_exc_e exc;
  } sq_uop_t;

  // Prediction metadata, written at S2 and returned with the commit update
  typedef struct packed {
    logic hit;
    logic [1:0] way;
  } sq_btb_meta_t;

  typedef struct packed {
    logic [1:0] valid;
    logic [1:0] p;
    logic [1:0] h;
    logic [1:0][BimWriteCountBits-1:0] writes;
  } sq_bim_meta_t;

  typedef struct packed {
    logic hit;
    logic [4:0] index;
  } sq_ubtb_meta_t;

  // TAGE prediction of one branch slot, as the commit update needs it; provider 0 is none
  typedef struct packed {
    logic [2:0] provider;
    logic signed [TageCtrBits-1:0] ctr;
    logic useful;
    logic provider_taken;
    logic alt_taken;
    logic used_alt;
    logic taken;
    logic [MaxTageTables-1:0] free;
  } sq_tage_slot_meta_t;

  typedef sq_tage_slot_meta_t [1:0] sq_tage_meta_t;

  // Indirect prediction; provider 0 is none
  typedef struct packed {
    logic [1:0] provider;
    logic [IndCtrBits-1:0] ctr;
    logic [IndTables-1:0] free;
  } sq_ind_meta_t;

  // History checkpoint: buffer pointer and every table's folds, before the block. Tables past
  // Cfg.TageTables and index bits past the build's row count are zero.
  typedef struct packed {
    logic [GhistPtrBits-1:0] ptr;
    logic [MaxTageTables-1:0][MaxTageIdxBits-1:0] idx;
    logic [MaxTageTables-1:0][TageTagBits-1:0] tag0;
    logic [MaxTageTables-1:0][TageTagBits-2:0] tag1;
  } sq_hist_cp_t;

  // History bits of one block, oldest in bit 0
  typedef struct packed {
    logic [1:0] count;
    logic [1:0] bits;
  } sq_hist_bits_t;

  // Return-stack checkpoint: top pointer, valid depth and top entry, before the block
  typedef struct packed {
    logic [RasPtrBits-1:0] ptr;
    logic [RasPtrBits:0] depth;
    logic [VaddrBits-2:0] top;
  } sq_ras_cp_t;

  typedef enum logic [1:0] {
    SqRasNone = 2'd0,
    SqRasPush = 2'd1,
    SqRasPop = 2'd2,
    SqRasPopPush = 2'd3
  } sq_ras_op_e;

  // Return-stack action of one block: the op of its taken end, and the return address to push
  typedef struct packed {
    sq_ras_op_e op;
    logic [VaddrBits-2:0] push;
  } sq_ras_act_t;

  // Statistical corrector, per slot: sum for TAGE's direction, and whether it inverted that
  typedef struct packed {
    logic valid;
    logic invert;
    logic signed [ScSumBits-1:0] sum;
  } sq_sc_slot_meta_t;

  typedef sq_sc_slot_meta_t [1:0] sq_sc_meta_t;

  // Loop predictor: one checkpointed entry as it was before the block
  typedef struct packed {
    logic valid;
    logic [LoopEntryBits-1:0] entry;
    logic [LoopCountBits-1:0] spec;
    logic in_sync;
    logic exit_seen;
  } sq_loop_cp_t;

  // Loop predictor: entry of each conditional slot, the leading slot's prediction, and the
  // checkpoint of two entries
  typedef struct packed {
    logic [1:0] hit;
    logic [1:0][LoopEntryBits-1:0] entry;
    logic slot;
    logic confident;
    logic avail;
    logic used;
    logic dir;
    logic other_dir;
    sq_loop_cp_t [1:0] cp;
  } sq_loop_meta_t;

  typedef struct packed {
    sq_btb_meta_t  btb;
    sq_bim_meta_t  bim;
    sq_ubtb_meta_t ubtb;
    sq_tage_meta_t tage;
    sq_ind_meta_t  ind;
    sq_sc_meta_t   sc;
    sq_loop_meta_t loop;
    sq_hist_cp_t   hist;
    sq_ras_cp_t    ras;
  } sq_pred_meta_t;

  // Stored form of a branch target
  typedef struct packed {
    logic [TargetLoBits-1:0] lo;
    sq_carry_e carry;
  } sq_target_t;

  // Main BTB and micro-BTB block entry
  typedef struct packed {
    logic valid;
    sq_hw_t offset;
    sq_cfi_e kind;
    sq_target_t target;
  } sq_btb_slot_t;

  typedef struct packed {
    logic [BtbTagBits-1:0] tag;
    logic cut;
    sq_btb_slot_t [1:0] slots;
  } sq_btb_entry_t;

  // Commit-order update sent to every predictor
  typedef struct packed {
    logic valid;
    sq_vaddr_t pc;
    sq_pd_summary_t pd;
    logic taken;
    sq_hw_t end_offset;
    sq_vaddr_t target;
    logic [1:0] br_taken;
    logic mispredict;
    sq_br_slot_t [1:0] pred_slots;
    sq_pred_meta_t meta;
  } sq_pred_update_t;

  // Performance events, one pulse or count per cycle
  typedef struct packed {
    logic block_predicted;
    logic redirect_backend;
    logic redirect_predecode;
    logic redirect_override;
    logic uop_cache_hit;
    logic uop_cache_miss;
    logic icache_miss;
    logic itlb_miss;
    logic update_drop;
    logic [4:0] uops_delivered;
    logic [1:0] sc_invert_right;
    logic [1:0] sc_invert_wrong;
    logic [1:0] loop_right;
    logic [1:0] loop_wrong;
    logic [1:0] loop_lost;
    logic [LoopEntryBits:0] loop_desync;
  } sq_perf_t;

  // Shared-TLB request and response
  typedef struct packed {
    sq_vpn_t vpn;
    sq_asid_t asid;
    sq_satp_mode_e mode;
    sq_priv_e priv;
  } sq_tlb_req_t;

  typedef struct packed {
    sq_ppn_t ppn;
    sq_page_size_e size;
    logic x;
    logic u;
    logic g;
    logic pmp_x;
    logic page_fault;
    logic access_fault;
  } sq_tlb_rsp_t;

  // AXI4 read address and read data channels
  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [AxiAddrBits-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } sq_axi_ar_t;

  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [255:0] data;
    logic [1:0] resp;
    logic last;
  } sq_axi_r_large_t;

  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [127:0] data;
    logic [1:0] resp;
    logic last;
  } sq_axi_r_small_t;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiBurstWrap = 2'b10;
  localparam logic [1:0] AxiRespOkay = 2'b00;

  // Register access
  typedef struct packed {
    logic write;
    logic [RegAddrBits-1:0] addr;
    logic [RegDataBits-1:0] wdata;
  } sq_reg_req_t;

  typedef struct packed {
    logic [RegDataBits-1:0] rdata;
    logic error;
  } sq_reg_rsp_t;

  // Circular FTQ order: distance of an index from the oldest entry
  function automatic logic [FtqIdxBits-1:0] sq_ftq_age(input logic [FtqIdxBits-1:0] idx,
                                                       input logic [FtqIdxBits-1:0] head,
                                                       input int unsigned entries);
    logic [FtqIdxBits:0] diff;
    diff = {1'b0, idx} - {1'b0, head};
    if (idx < head) diff = diff + (FtqIdxBits + 1)'(entries);
    return diff[FtqIdxBits-1:0];
  endfunction

  // A redirect squashes every block younger than the one it names, and on an override that block
  // too, unless the override keeps it in F2
  function automatic logic sq_squashes_block(
      input sq_redirect_t redirect, input logic [FtqIdxBits-1:0] idx,
      input logic [FtqIdxBits-1:0] head, input int unsigned entries);
    logic [FtqIdxBits-1:0] age;
    logic [FtqIdxBits-1:0] redirect_age;
    age = sq_ftq_age(idx, head, entries);
    redirect_age = sq_ftq_age(redirect.ftq_idx, head, entries);
    return redirect.valid && ((age > redirect_age) ||
                              (redirect.src == SqSrcOverride && age == redirect_age &&
                               !redirect.keep));
  endfunction

  // Per instruction, a back-end redirect also squashes the named block after the named offset,
  // or from it on for a replay or a trap
  function automatic logic sq_squashes_inst(
      input sq_redirect_t redirect, input logic [FtqIdxBits-1:0] idx,
      input logic signed [OffsetBits-1:0] offset, input logic [FtqIdxBits-1:0] head,
      input int unsigned entries);
    logic past;
    past = (offset > redirect.offset) ||
        ((redirect.kind == SqRedirReplay || redirect.kind == SqRedirTrap) &&
         offset == redirect.offset);
    return sq_squashes_block(
        redirect, idx, head, entries
    ) || (redirect.valid && redirect.src == SqSrcBackend && idx == redirect.ftq_idx && past);
  endfunction

  function automatic logic [FtqIdxBits-1:0] sq_ftq_next(input logic [FtqIdxBits-1:0] idx,
                                                        input int unsigned entries);
    return (idx == FtqIdxBits'(entries - 1)) ? '0 : idx + 1'b1;
  endfunction

  // Return-stack op of a taken CFI kind
  function automatic sq_ras_op_e sq_ras_op(input sq_cfi_e kind);
    unique case (kind)
      SqCfiCall, SqCfiIndCall: return SqRasPush;
      SqCfiRet: return SqRasPop;
      SqCfiRetCall: return SqRasPopPush;
      default: return SqRasNone;
    endcase
  endfunction

  // XOR of the Width-bit chunks of a halfword address, for predictor indices and tags
  function automatic logic [15:0] sq_chunk_fold(input logic [VaddrBits-2:0] value,
                                               input int unsigned width);
    logic [15:0] result;
    result = '0;
    for (int unsigned bit_index = 0; bit_index < VaddrBits - 1; bit_index++) begin
      result[bit_index%width] = result[bit_index%width] ^ value[bit_index];
    end
    return result;
  endfunction

  // Expand a stored target against the start PC of its block
  function automatic sq_vaddr_t sq_target_expand(input sq_vaddr_t pc, input sq_target_t target);
    logic [VaddrBits-TargetLoBits-2:0] upper;
    upper = pc[VaddrBits-1:TargetLoBits+1];
    unique case (target.carry)
      SqCarryInc: upper = upper + 1'b1;
      SqCarryDec: upper = upper - 1'b1;
      default: upper = upper;
    endcase
    return {upper, target.lo, 1'b0};
  endfunction

  // Compress a full target into its stored form; false when it is out of reach
  function automatic logic sq_target_fits(input sq_vaddr_t pc, input sq_vaddr_t target);
    logic [VaddrBits-TargetLoBits-2:0] pc_upper;
    logic [VaddrBits-TargetLoBits-2:0] target_upper;
    pc_upper = pc[VaddrBits-1:TargetLoBits+1];
    target_upper = target[VaddrBits-1:TargetLoBits+1];
    return (target_upper == pc_upper) || (target_upper == pc_upper + 1'b1) ||
        (target_upper == pc_upper - 1'b1);
  endfunction

  function automatic sq_target_t sq_target_compress(input sq_vaddr_t pc, input sq_vaddr_t target);
    sq_target_t result;
    logic [VaddrBits-TargetLoBits-2:0] pc_upper;
    logic [VaddrBits-TargetLoBits-2:0] target_upper;
    pc_upper = pc[VaddrBits-1:TargetLoBits+1];
    target_upper = target[VaddrBits-1:TargetLoBits+1];
    result.lo = target[TargetLoBits:1];
    if (target_upper == pc_upper + 1'b1) result.carry = SqCarryInc;
    else if (target_upper == pc_upper - 1'b1) result.carry = SqCarryDec;
    else result.carry = SqCarrySame;
    return result;
  endfunction

endpackage
