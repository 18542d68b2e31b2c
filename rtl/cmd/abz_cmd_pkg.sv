// Command processor definitions

package abz_cmd_pkg;

  import abz_pkg::*;

  // Register and ring geometry
  localparam int unsigned RingIdxW = 16;
  localparam int unsigned RingLog2W = 5;
  localparam int unsigned RingLog2Max = 16;
  localparam int unsigned WeightW = 8;
  localparam int unsigned CoalCountW = 8;
  localparam int unsigned CoalTimeW = 16;
  localparam int unsigned DiscardW = 16;
  localparam int unsigned IntBits = 2;

  // Jobs one queue may hold, so a stopped queue leaves tags for the others
  localparam int unsigned QueueJobLimit = NumTags / 2;

  // Engine identity and capabilities
  localparam logic [31:0] EngineId = 32'h4142_5A01;
  localparam logic [31:0] EngineCap = {
    4'd0, 4'(NumMemIds), 8'(RingLog2Max), 8'(NumTags), 8'(NumQueues)
  };

  // Register offsets, engine block
  localparam logic [AxilAddrW-1:0] RegId = 12'h000;
  localparam logic [AxilAddrW-1:0] RegCap = 12'h004;
  localparam logic [AxilAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [AxilAddrW-1:0] RegStatus = 12'h00C;
  localparam logic [AxilAddrW-1:0] RegIrq = 12'h010;
  localparam logic [AxilAddrW-1:0] RegEccInject = 12'h020;
  localparam logic [AxilAddrW-1:0] RegEccCount = 12'h040;

  // Register offsets, queue block
  localparam logic [AxilAddrW-1:0] QueueBlockBase = 12'h100;
  localparam int unsigned QueueBlockShift = 7;
  localparam int unsigned QueueOffW = QueueBlockShift;
  localparam logic [QueueOffW-1:0] QRegCtrl = 7'h00;
  localparam logic [QueueOffW-1:0] QRegStatus = 7'h04;
  localparam logic [QueueOffW-1:0] QRegSqBaseLo = 7'h08;
  localparam logic [QueueOffW-1:0] QRegSqBaseHi = 7'h0C;
  localparam logic [QueueOffW-1:0] QRegCqBaseLo = 7'h10;
  localparam logic [QueueOffW-1:0] QRegCqBaseHi = 7'h14;
  localparam logic [QueueOffW-1:0] QRegSqSize = 7'h18;
  localparam logic [QueueOffW-1:0] QRegCqSize = 7'h1C;
  localparam logic [QueueOffW-1:0] QRegWeight = 7'h20;
  localparam logic [QueueOffW-1:0] QRegCoalCount = 7'h24;
  localparam logic [QueueOffW-1:0] QRegCoalTime = 7'h28;
  localparam logic [QueueOffW-1:0] QRegSqTail = 7'h30;
  localparam logic [QueueOffW-1:0] QRegCqHead = 7'h34;
  localparam logic [QueueOffW-1:0] QRegSqHead = 7'h38;
  localparam logic [QueueOffW-1:0] QRegCqTail = 7'h3C;
  localparam logic [QueueOffW-1:0] QRegIntStatus = 7'h40;
  localparam logic [QueueOffW-1:0] QRegIntMask = 7'h44;
  localparam logic [QueueOffW-1:0] QRegErrCause = 7'h48;
  localparam logic [QueueOffW-1:0] QRegErrInfo = 7'h4C;
  localparam logic [QueueOffW-1:0] QRegErrClear = 7'h50;
  localparam logic [QueueOffW-1:0] QRegDiscard = 7'h54;

  // Interrupt status bits
  localparam int unsigned IntCq = 0;
  localparam int unsigned IntErr = 1;

  typedef logic [RingIdxW-1:0] ring_idx_t;
  typedef logic [RingLog2W-1:0] ring_log2_t;
  typedef logic [QidW-1:0] qid_t;

  // Queue configuration held in the register file
  typedef struct packed {
    addr_t                 sq_base;
    addr_t                 cq_base;
    ring_log2_t            sq_log2;
    ring_log2_t            cq_log2;
    logic [WeightW-1:0]    weight;
    logic [CoalCountW-1:0] coal_count;
    logic [CoalTimeW-1:0]  coal_time;
    logic [IntBits-1:0]    int_mask;
  } q_cfg_t;

  // Register write forwarded to a queue
  typedef enum logic [2:0] {
    EvEnable,
    EvSqTail,
    EvCqHead,
    EvIntClear,
    EvErrClear
  } reg_evt_kind_e;

  typedef struct packed {
    logic          valid;
    qid_t          qid;
    reg_evt_kind_e kind;
    logic [31:0]   data;
  } reg_evt_t;

  // Queue state shown in the register file
  typedef struct packed {
    logic                enabled;
    logic                busy;
    logic                error;
    logic                head_valid;
    ring_idx_t           sq_tail;
    ring_idx_t           cq_head;
    ring_idx_t           sq_head;
    ring_idx_t           cq_tail;
    logic                cq_phase;
    logic [IntBits-1:0]  int_status;
    qerr_e               err_cause;
    logic [31:0]         err_info;
    logic [DiscardW-1:0] discard;
  } q_stat_t;

  // Datapath a job needs
  typedef enum logic [1:0] {
    KindLocal,
    KindCompress,
    KindDecompress
  } job_kind_e;

  // Decoded head descriptor of a queue
  typedef struct packed {
    job_kind_e           kind;
    err_e                err;
    opcode_e             opcode;
    logic                verify;
    framing_e            framing;
    effort_t             effort;
    logic [31:0]         job_id;
    logic                src_sg;
    addr_t               src_addr;
    len_t                src_len;
    logic [SgCountW-1:0] src_sg_count;
    logic                dst_sg;
    addr_t               dst_addr;
    len_t                dst_len;
    logic [SgCountW-1:0] dst_sg_count;
    dict_ref_t           dict;
    logic                wait_idle;
    logic                cont;
    logic                more;
    addr_t               ctx_out_addr;
    logic [31:0]         stream_seq;
  } head_t;

  // Loaded state block of a cont job, held for its dispatch
  typedef struct packed {
    logic        valid;
    qid_t        qid;
    err_e        err;
    dict_ref_t   hist;
    logic [31:0] crc32;
    logic [31:0] adler32;
    logic [63:0] total_len;
    logic [31:0] hist_adler32;
    logic [2:0]  bit_count;
    logic [6:0]  bits;
  } load_slot_t;

  // What happens to the records of a queue
  typedef enum logic [1:0] {
    RecWrite,
    RecPark,
    RecDiscard
  } rec_mode_e;

  // Job entered into the tag table at dispatch
  typedef struct packed {
    tag_t        tag;
    qid_t        qid;
    logic        local_job;
    err_e        local_err;
    opcode_e     opcode;
    logic [31:0] job_id;
    ring_idx_t   slot;
    logic        phase;
    ring_idx_t   sq_head;
    logic        save;
    framing_e    framing;
    addr_t       ctx_addr;
    logic [31:0] seq;
  } tag_alloc_t;

  // Tag table words held in RAM, written at dispatch
  typedef struct packed {
    opcode_e     opcode;
    logic [31:0] job_id;
    logic        phase;
    ring_idx_t   sq_head;
    err_e        local_err;
    framing_e    framing;
    addr_t       ctx_addr;
    logic [31:0] seq;
  } tag_job_t;

  // Datapath result of a job
  typedef struct packed {
    err_e        err;
    len_t        consumed;
    logic [31:0] crc32;
    logic [31:0] adler32;
    stream_end_t stream;
  } tag_dp_t;

  // Write engine result of a job
  typedef struct packed {
    err_e err;
    len_t produced;
  } tag_wr_t;

  // Index mask of a ring of 2^log2 slots
  function automatic ring_idx_t ring_mask(ring_log2_t log2);
    logic [RingIdxW:0] size;
    size = (RingIdxW + 1)'(1) << log2;
    return ring_idx_t'(size - 1'b1);
  endfunction

  // Next slot with wrap
  function automatic ring_idx_t ring_next(ring_idx_t idx, ring_log2_t log2);
    return (idx + 1'b1) & ring_mask(log2);
  endfunction

endpackage
