// Reduced configurations and sizes of the proof harnesses
package sq_formal_pkg;
  import sq_pkg::*;

  // Update queue at its real depth and wait limit, two banks of four rows
  function automatic sq_cfg_t updq_cfg();
    sq_cfg_t cfg;
    cfg = SqSmallCfg;
    cfg.PredBanks = 2;
    return cfg;
  endfunction

  localparam sq_cfg_t UpdqCfg = updq_cfg();
  localparam int unsigned UpdqRowBits = 2;
  localparam int unsigned UpdqDataBits = 2;

  // Wait bound of an accepted update. An aged update holds S0, except in the two cycles after a
  // cycle without a prediction read, so from then on prediction takes at most two cycles in three.
  // Every update ahead of it on its bank needs one access, or a read and a write two cycles apart.
  // The bound is the smallest that the wait proof passes with at one, two and three queue slots.
  function automatic int unsigned updq_wait_bound(bit rmw, int unsigned depth);
    return UpdqCfg.UpdMaxWait + (rmw ? 6 : 2) * depth - 1;
  endfunction

  // Four MSHRs, 16-byte lines in two beats, four sets of four ways
  function automatic sq_cfg_t mshr_cfg();
    sq_cfg_t cfg;
    cfg = SqSmallCfg;
    cfg.IcacheBytes = 256;
    cfg.IcacheWays = 4;
    cfg.IcacheLineBytes = 16;
    cfg.AxiDataBits = 64;
    cfg.MshrCount = 4;
    return cfg;
  endfunction

  localparam sq_cfg_t MshrCfg = mshr_cfg();
  localparam int unsigned MshrLineBits = PaddrBits - 4;
  localparam int unsigned MshrFreeLineBits = 3;
  localparam int unsigned MshrDataBits = 64;

  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [63:0] data;
    logic [1:0] resp;
    logic last;
  } formal_axi_r_t;

  // Return stack of four entries
  function automatic sq_cfg_t ras_cfg();
    sq_cfg_t cfg;
    cfg = SqSmallCfg;
    cfg.RasEntries = 4;
    return cfg;
  endfunction

  localparam sq_cfg_t RasCfg = ras_cfg();
  localparam int unsigned RasFreeBits = 4;

  // FTQ of four blocks
  function automatic sq_cfg_t ftq_cfg();
    sq_cfg_t cfg;
    cfg = SqSmallCfg;
    cfg.FtqEntries = 4;
    return cfg;
  endfunction

  localparam sq_cfg_t FtqCfg = ftq_cfg();
  localparam int unsigned FtqTagBits = 7;

endpackage
