// Shared configuration, core and fabric types of the L1 data cache.
package gl_pkg;

  // ADDRESS AND LINE GEOMETRY
  localparam int unsigned PaW = 56;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned OffW = 6;  // byte offset in a line
  localparam int unsigned NumSets = 64;
  localparam int unsigned SetW = 6;
  localparam int unsigned LineW = PaW - OffW;  // PA[55:6]
  localparam int unsigned TagW = PaW - 12;  // PA[55:12]
  localparam int unsigned PpnW = PaW - 12;
  localparam int unsigned VpnW = 16;  // VA[27:12] for the micro-tag hash
  localparam int unsigned UtagW = 8;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankW = 3;
  localparam int unsigned WordW = 64;
  localparam int unsigned BeatW = 256;
  localparam int unsigned NumBeats = 2;
  localparam int unsigned LineBits = LineBytes * 8;

  // WIDEST BUILD
  localparam int unsigned MaxWays = 16;
  localparam int unsigned WayW = 4;
  localparam int unsigned MaxLdPipes = 2;
  localparam int unsigned MaxMshr = 16;
  localparam int unsigned MshrW = 4;
  localparam int unsigned MaxStBuf = 16;
  localparam int unsigned StBufW = 4;

  // IDS
  localparam int unsigned LdIdW = 7;  // LQ index plus wrap bit
  localparam int unsigned AmoIdW = 4;
  localparam int unsigned TxnW = 5;  // {victim, index} on REQ
  localparam int unsigned SnpIdW = 6;
  localparam int unsigned RegAddrW = 8;
  localparam int unsigned RegW = 64;

  // FABRIC PORT QUEUES
  // The state pipe reserves REQ slots against the fabric port's queue of
  // Evicts and writebacks, so both units take its depth from here.
  localparam int unsigned CohReqDepth = 4;
  localparam int unsigned CohReqCountW = $clog2(CohReqDepth + 1);

  // CONFIGURATION
  typedef struct packed {
    int unsigned NumWays;
    int unsigned NumLdPipes;
    int unsigned NumMshr;
    int unsigned NumTargets;     // per MSHR
    int unsigned NumPendMiss;    // pending-miss queue entries
    int unsigned NumStBuf;
    int unsigned NumFillBuf;
    int unsigned NumVictBuf;
    int unsigned NumSnpDataBuf;
    int unsigned NumNotice;      // eviction notice queue
    int unsigned DatInDepth;     // DAT in receive entries, credits advertised
    int unsigned SnpInDepth;
    int unsigned RspInDepth;
  } gl_cfg_t;

  localparam gl_cfg_t GlCfgLarge = '{
      NumWays: 16,
      NumLdPipes: 2,
      NumMshr: 16,
      NumTargets: 8,
      NumPendMiss: 4,
      NumStBuf: 16,
      NumFillBuf: 6,
      NumVictBuf: 4,
      NumSnpDataBuf: 2,
      NumNotice: 8,
      DatInDepth: 6,
      SnpInDepth: 4,
      RspInDepth: 4
  };

  localparam gl_cfg_t GlCfgSmall = '{
      NumWays: 8,
      NumLdPipes: 1,
      NumMshr: 8,
      NumTargets: 8,
      NumPendMiss: 2,
      NumStBuf: 8,
      NumFillBuf: 2,
      NumVictBuf: 2,
      NumSnpDataBuf: 2,
      NumNotice: 8,
      DatInDepth: 6,
      SnpInDepth: 4,
      RspInDepth: 4
  };

  // LINE STATE
  typedef enum logic [2:0] {
    MoesiI = 3'd0,
    MoesiS = 3'd1,
    MoesiE = 3'd2,
    MoesiO = 3'd3,
    MoesiM = 3'd4
  } gl_moesi_e;

  // CORE CHANNELS
  typedef enum logic [1:0] {
    SizeB = 2'd0,
    SizeH = 2'd1,
    SizeW = 2'd2,
    SizeD = 2'd3
  } gl_size_e;

  typedef enum logic [1:0] {
    LdOk    = 2'd0,
    LdRetry = 2'd1,
    LdError = 2'd2
  } gl_status_e;

  typedef struct packed {
    logic [LdIdW-1:0] id;
    logic [11:0]      va;    // VA[11:0], set index and offset
    logic [VpnW-1:0]  vpn;   // VA[27:12], micro-tag hash only
    gl_size_e         size;
    logic             sign;
  } gl_ld_req_t;

  typedef struct packed {
    logic            cancel;  // TLB miss or fault
    logic [PpnW-1:0] ppn;     // PA[55:12]
  } gl_ld_pa_t;

  typedef struct packed {
    logic [LdIdW-1:0] id;
    logic [WordW-1:0] data;
    gl_status_e       status;
  } gl_ld_rsp_t;

  typedef struct packed {
    logic [LdIdW-1:0] id;
    logic             younger;  // and every younger load
  } gl_ld_kill_t;

  typedef struct packed {
    logic [PaW-1:3]   wpa;   // PA[55:3]
    logic [7:0]       mask;
    logic [WordW-1:0] data;  // in byte lanes of the word
  } gl_st_req_t;

  typedef enum logic [3:0] {
    AmoLr       = 4'd0,
    AmoSc       = 4'd1,
    AmoSwap     = 4'd2,
    AmoAdd      = 4'd3,
    AmoAnd      = 4'd4,
    AmoOr       = 4'd5,
    AmoXor      = 4'd6,
    AmoMin      = 4'd7,
    AmoMax      = 4'd8,
    AmoMinu     = 4'd9,
    AmoMaxu     = 4'd10,
    AmoCboClean = 4'd11,
    AmoCboInval = 4'd12,
    AmoCboFlush = 4'd13
  } gl_amo_op_e;

  typedef struct packed {
    logic [AmoIdW-1:0] id;
    gl_amo_op_e        op;
    logic              dword;  // 1 for D, 0 for W
    logic [PaW-1:0]    pa;
    logic [WordW-1:0]  data;
  } gl_amo_req_t;

  typedef struct packed {
    logic [AmoIdW-1:0] id;
    logic [WordW-1:0]  data;
    gl_status_e        status;
  } gl_amo_rsp_t;

  typedef struct packed {
    logic [RegAddrW-1:0] addr;
    logic                write;
    logic [RegW-1:0]     wdata;
  } gl_reg_req_t;

  typedef struct packed {
    logic [RegW-1:0] rdata;
    logic            error;
  } gl_reg_rsp_t;

  typedef enum logic [1:0] {
    EvnSnoop   = 2'd0,
    EvnReplace = 2'd1,
    EvnMaint   = 2'd2
  } gl_evn_cause_e;

  typedef struct packed {
    logic [LineW-1:0] line;
    gl_evn_cause_e    cause;
    logic             all_lines;  // overflow, covers every line
  } gl_evn_t;

  // FABRIC MESSAGES
  typedef enum logic [2:0] {
    ReqReadShared = 3'd0,
    ReqReadUnique = 3'd1,
    ReqUpgrade    = 3'd2,
    ReqWriteBack  = 3'd3,
    ReqWriteClean = 3'd4,
    ReqEvict      = 3'd5
  } gl_req_op_e;

  typedef enum logic [1:0] {
    SnpShared  = 2'd0,
    SnpUnique  = 2'd1,
    SnpInvalid = 2'd2
  } gl_snp_op_e;

  typedef enum logic [0:0] {
    RspSnpResp = 1'b0,
    RspCompAck = 1'b1
  } gl_rsp_out_op_e;

  typedef enum logic [1:0] {
    RspComp    = 2'd0,
    RspWbGo    = 2'd1,
    RspWbStale = 2'd2
  } gl_rsp_in_op_e;

  typedef enum logic [0:0] {
    DatWbData  = 1'b0,
    DatSnpData = 1'b1
  } gl_dat_out_op_e;

  typedef struct packed {
    gl_req_op_e       op;
    logic [TxnW-1:0]  txn;        // MSHR or victim buffer entry, none for Evict
    logic [LineW-1:0] line;
    logic             crit_beat;  // beat to send first
  } gl_req_flit_t;

  typedef struct packed {
    gl_snp_op_e        op;
    logic [SnpIdW-1:0] snp_id;
    logic [LineW-1:0]  line;
  } gl_snp_flit_t;

  typedef struct packed {
    gl_rsp_out_op_e    op;
    logic [SnpIdW-1:0] id;     // snoop id, or txn for CompAck
    gl_moesi_e         state;  // final state of SnpResp: I, S or O
    logic              data;   // SnpData follows
  } gl_rsp_out_flit_t;

  typedef struct packed {
    gl_rsp_in_op_e   op;
    logic [TxnW-1:0] txn;
  } gl_rsp_in_flit_t;

  typedef struct packed {
    gl_dat_out_op_e    op;
    logic [SnpIdW-1:0] id;    // txn for WbData, snoop id for SnpData
    logic              beat;
    logic [BeatW-1:0]  data;
  } gl_dat_out_flit_t;

  typedef struct packed {
    logic [TxnW-1:0]  txn;
    gl_moesi_e        grant;  // S, E or M
    logic             beat;
    logic             error;
    logic [BeatW-1:0] data;
  } gl_dat_in_flit_t;

  // INTERNAL CHANNELS
  typedef enum logic [1:0] {
    TgtLoad  = 2'd0,
    TgtStore = 2'd1,
    TgtAmo   = 2'd2
  } gl_tgt_kind_e;

  // MSHR target: a load (pipe, LQ id) or a store buffer entry or the atomic unit
  typedef struct packed {
    gl_tgt_kind_e     kind;
    logic             pipe;
    logic [LdIdW-1:0] id;      // LQ id, or store buffer entry
    logic [OffW-1:0]  offset;
    gl_size_e         size;
    logic             sign;
  } gl_tgt_t;

  typedef struct packed {
    logic [LineW-1:0] line;
    logic             unique_req;  // needs M: ReadUnique, or Upgrade from S or O
    logic             upgrade;     // line held in S or O
    logic [UtagW-1:0] utag;        // micro-tag of the first target, written at install
    gl_tgt_t          tgt;
  } gl_miss_req_t;

  typedef enum logic [1:0] {
    MissAlloc = 2'd0,
    MissMerge = 2'd1,
    MissQueue = 2'd2,
    MissRetry = 2'd3
  } gl_miss_res_e;

  // answer to one load target from the fill path
  typedef struct packed {
    logic [LdIdW-1:0] id;
    logic [WordW-1:0] word;    // the 8-byte word holding the load
    logic [2:0]       offset;
    gl_size_e         size;
    logic             sign;
    logic             error;
  } gl_fill_rsp_t;

  typedef enum logic [0:0] {
    InstFill    = 1'b0,
    InstUpgrade = 1'b1
  } gl_inst_kind_e;

  // store buffer entry or atomic unit waiting on a miss, granted by its install
  typedef struct packed {
    logic              valid;
    logic              amo;
    logic [StBufW-1:0] entry;
  } gl_perm_tgt_t;

  // fill buffer line or granted upgrade waiting for the state pipe
  typedef struct packed {
    gl_inst_kind_e    kind;
    logic [MshrW-1:0] index;  // fill buffer entry, or MSHR for an upgrade
    logic [LineW-1:0] line;
    gl_moesi_e        grant;
    gl_perm_tgt_t     perm;
  } gl_install_t;

  // LINE LOCKS
  // The store buffer and the atomic unit each present two locked or held lines
  // to the state pipe.
  localparam int unsigned NumStLocks = 2;
  localparam int unsigned NumAmoLocks = 2;
  localparam int unsigned NumLocks = NumStLocks + NumAmoLocks;

  // store buffer entry asking the state pipe for write permission
  typedef struct packed {
    logic [LineW-1:0]  line;
    logic [StBufW-1:0] entry;
  } gl_st_op_t;

  typedef enum logic [1:0] {
    StGrant = 2'd0,  // line in M and locked for the entry's write
    StWait  = 2'd1,  // target of an MSHR, woken by its fill or grant
    StRetry = 2'd2   // ask again later
  } gl_st_res_kind_e;

  typedef struct packed {
    gl_st_res_kind_e   kind;
    logic [StBufW-1:0] entry;
    logic [WayW-1:0]   way;      // granted way
    logic              install;  // granted by the install of its miss
  } gl_st_res_t;

  // ATOMIC UNIT AND STATE PIPE
  // The atomic unit has one operation open at a time. LR, SC and AMOs ask for
  // the line in E or M, CBOs act on the line by address, and the flush walker
  // names one way of one set.
  typedef enum logic [1:0] {
    AmoOpUnique = 2'd0,  // LR, SC or AMO: line in E or M, locked when granted
    AmoOpClean  = 2'd1,  // CBO clean
    AmoOpFlush  = 2'd2,  // CBO flush or inval
    AmoOpWalk   = 2'd3   // flush-all: one way of one set
  } gl_amo_op_kind_e;

  typedef struct packed {
    gl_amo_op_kind_e  kind;
    logic             write;  // SC or AMO: T2 writes M
    logic             sc;     // SC of a set reservation, admitted while a snoop waits
    logic [LineW-1:0] line;   // only line[SetW-1:0], the set, for a walk
    logic [WayW-1:0]  way;    // walk only
  } gl_amo_op_t;

  typedef enum logic [2:0] {
    AmoResGrant = 3'd0,  // line in E or M, locked for the unit's access
    AmoResWait  = 3'd1,  // target of an MSHR, woken by its fill or grant
    AmoResRetry = 3'd2,  // ask again later
    AmoResDone  = 3'd3,  // CBO or walk step done, an Evict if any is queued
    AmoResWb    = 3'd4,  // writeback queued, done at the writeback's end
    AmoResFail  = 3'd5   // SC: line not in E or M, nothing written
  } gl_amo_res_kind_e;

  typedef struct packed {
    gl_amo_res_kind_e kind;
    logic [WayW-1:0]  way;      // granted way
    logic             install;  // granted by the install of its miss
  } gl_amo_res_t;

  // one bank access; row is {set, way}
  typedef struct packed {
    logic                 write;
    logic [SetW+WayW-1:0] row;
    logic [WordW-1:0]     wdata;
  } gl_bank_req_t;

  // HELPERS
  function automatic logic [UtagW-1:0] utag_hash(logic [VpnW-1:0] vpn);
    return vpn[7:0] ^ vpn[15:8];
  endfunction

  function automatic logic ld_younger(logic [LdIdW-1:0] a, logic [LdIdW-1:0] b);
    // a is younger than b, with the wrap bit as MSB
    if (a[LdIdW-1] == b[LdIdW-1]) return a[LdIdW-2:0] > b[LdIdW-2:0];
    return a[LdIdW-2:0] < b[LdIdW-2:0];
  endfunction

  // a kill of kill_id, and of every younger load when younger is set, covers id
  function automatic logic ld_kill_covers(logic [LdIdW-1:0] id, logic [LdIdW-1:0] kill_id,
                                          logic younger);
    return id == kill_id || (younger && ld_younger(id, kill_id));
  endfunction

  function automatic logic size_aligned(logic [2:0] offset, gl_size_e size);
    case (size)
      SizeB:   return 1'b1;
      SizeH:   return offset[0] == 1'b0;
      SizeW:   return offset[1:0] == 2'b00;
      default: return offset == 3'b000;
    endcase
  endfunction

  // pick a load's bytes out of its word, right-aligned and extended
  function automatic logic [WordW-1:0] ld_align(logic [WordW-1:0] word, logic [2:0] offset,
                                                gl_size_e size, logic sign);
    logic [WordW-1:0] shifted;
    shifted = word >> {offset, 3'b000};
    case (size)
      SizeB:   return {{56{sign & shifted[7]}}, shifted[7:0]};
      SizeH:   return {{48{sign & shifted[15]}}, shifted[15:0]};
      SizeW:   return {{32{sign & shifted[31]}}, shifted[31:0]};
      default: return shifted;
    endcase
  endfunction

  // a store mask is one naturally aligned group of 1, 2, 4 or 8 bytes
  function automatic logic st_mask_aligned(logic [7:0] mask);
    case (mask)
      8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40, 8'h80,
      8'h03, 8'h0c, 8'h30, 8'hc0, 8'h0f, 8'hf0, 8'hff:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

endpackage
