// Match finder definitions

package abz_lz_match_pkg;

  import abz_pkg::*;

  // Field widths of the full geometry. A reduced instance leaves the upper bits of these fields
  // zero.

  // Hash geometry
  localparam int unsigned BankW = $clog2(HashBanks);
  localparam int unsigned RowW = $clog2(HashRows);
  localparam int unsigned HashTagW = 8;
  localparam int unsigned PosW = 16;
  localparam logic [31:0] HashMult = 32'h9E3779B1;

  // Window geometry
  localparam int unsigned WinAddrW = $clog2(WindowBytes);
  localparam int unsigned WinBanks = 4;
  localparam int unsigned WinBankSelW = $clog2(WinBanks);
  localparam int unsigned WinWordBytes = 8;
  localparam int unsigned WinWordW = WinWordBytes * 8;
  localparam int unsigned WinBankDepth = WindowBytes / (WinBanks * WinWordBytes);
  localparam int unsigned WinBankAddrW = $clog2(WinBankDepth);
  localparam int unsigned SlotW = $clog2(WindowBytes / Lanes);

  // Compare geometry
  localparam int unsigned CmpBytes = 16;
  localparam int unsigned CmpLenW = $clog2(CmpBytes + 1);
  localparam int unsigned FetchWords = 3;

  // Deep mode chains
  localparam int unsigned LinkW = $clog2(DeepMaxDist + 1);
  localparam int unsigned WalkDepthMax = 4 << (EffortMax - 1);
  localparam int unsigned WalkDepthW = $clog2(WalkDepthMax + 1);

  // Blocks
  localparam int unsigned BlockGroups = BlockMaxBytes / Lanes;
  localparam int unsigned BlkGrpW = $clog2(BlockGroups);
  localparam int unsigned BlockCutMatches = BlockMaxTokens - 11;
  localparam int unsigned MatchCntW = $clog2(BlockMaxTokens + 1);

  // Pipeline
  localparam int unsigned JobSeqW = 2;
  localparam int unsigned GroupIdxW = LenW - 3;
  localparam int unsigned OutDepth = 40;
  localparam int unsigned LenDepth = 32;

  // History save
  localparam int unsigned SaveRowBytes = WinBanks * WinWordBytes;
  localparam int unsigned SaveOffW = $clog2(SaveRowBytes);
  localparam int unsigned SaveRowsW = $clog2(WindowBytes / SaveRowBytes + 2);
  localparam int unsigned SaveJobDepth = 4;
  localparam int unsigned SaveResDepth = 4;

  typedef enum int unsigned {
    StIn   = 0,
    StHash = 1,
    StArb  = 2,
    StRam  = 3,
    StCand = 4,
    StWrd  = 5,
    StCmp  = 6,
    StSel  = 7,
    StOut  = 8
  } stage_e;

  localparam int unsigned NumStages = 9;

  // Group control carried down the pipeline. The first group of a job may be a dictionary group,
  // and head marks the job's first group that is selected.
  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic                 head;
    logic                 dict;
    logic                 save;
    logic [LaneW-1:0]     pad;
    logic                 last;
    logic [JobSeqW-1:0]   job;
    effort_t              effort;
    tag_t                 tag;
    err_e                 err;
    logic [Lanes*8-1:0]   bytes;
    logic [LaneW:0]       nbytes;
    logic [GroupIdxW-1:0] gidx;
    logic [SlotW-1:0]     slot;
    logic [SlotW-1:0]     base;
  } lz_ctl_t;

  // Hash row, two ways
  typedef struct packed {
    logic [PosW-1:0]     pos;
    logic [HashTagW-1:0] tag;
  } hash_way_t;

  typedef struct packed {
    logic      way1_valid;
    hash_way_t way1;
    hash_way_t way0;
  } hash_row_t;

  localparam int unsigned HashRowW = $bits(hash_row_t);

  // Lane lookup from the arbiter. A deep group serves its rows over several passes, and the
  // lanes of one row share a pass. ins marks the highest lane of its row, which is inserted, and
  // lower_dist is the distance to the next lower lane of the row (0 for none).
  typedef struct packed {
    logic                served;
    logic [BankW-1:0]    bank;
    logic [RowW-1:0]     row;
    logic [HashTagW-1:0] tag;
    logic [LaneW-1:0]    pass;
    logic                ins;
    logic [LaneW-1:0]    lower_dist;
  } lane_req_t;

  // Bank access of the first pass from the arbiter
  typedef struct packed {
    logic            used;
    logic [RowW-1:0] row;
  } bank_req_t;

  // Chain start and link of one lane in deep mode, beside its candidate. The walk starts at
  // way 0 at head_dist back, and link is written to the window with the group (0 is none).
  typedef struct packed {
    logic              head_valid;
    logic              head_tag_ok;
    logic [PosW-1:0]   head_dist;
    logic [LinkW-1:0]  link;
  } lane_chain_t;

  // Candidate of one lane
  typedef struct packed {
    logic                  valid;
    logic [WinAddrW-1:0]   pos;
    logic [MatchDistW-1:0] distance;
  } lane_cand_t;

  // Compare result of one lane
  typedef struct packed {
    logic [CmpLenW-1:0]      len;
    logic [MatchDistW-1:0]   distance;
    logic [WinAddrW-1:0]     next_addr;
    logic [WinBankAddrW-1:0] next_row_inc;
  } lane_len_t;

  // Continuation read for lane 0
  typedef struct packed {
    logic                    valid;
    logic [WinAddrW-1:0]     addr;
    logic [WinBankAddrW-1:0] row_inc;
    logic [MatchLenW-1:0]    rem;
    logic [MatchDistW-1:0]   distance;
  } cont_req_t;

  // Save job as taken, in job order
  typedef struct packed {
    addr_t               ctx_addr;
    logic [DictLenW-1:0] dict_len;
  } save_job_t;

  // Save result of one job, in job order
  typedef struct packed {
    logic [DictLenW-1:0] hist_len;
    logic [31:0]         hist_adler32;
    logic                ecc_err;
  } save_res_t;

endpackage
