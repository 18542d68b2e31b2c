// Abadan-CDE shared definitions

package abz_pkg;

  // Bus widths
  localparam int unsigned AxiAddrW = 64;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;

  // Beat geometry
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned BeatCntW = $clog2(BeatBytes + 1);
  localparam int unsigned BurstBytes = 128;
  localparam int unsigned BurstBeats = BurstBytes / BeatBytes;
  localparam int unsigned MaxRdOutstanding = 16;

  // Queues and jobs
  localparam int unsigned NumQueues = 8;
  localparam int unsigned QidW = $clog2(NumQueues);
  localparam int unsigned TagW = 4;
  localparam int unsigned NumTags = 1 << TagW;
  localparam int unsigned LenW = 32;
  localparam int unsigned SgCountW = 16;

  // Host memory structures, in bytes
  localparam int unsigned SqeBytes = 64;
  localparam int unsigned CqeBytes = 32;
  localparam int unsigned SgEntryBytes = 16;

  // Compressor geometry
  localparam int unsigned Lanes = 8;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned MaxMatchStarts = 3;
  localparam int unsigned MinMatch = 3;
  localparam int unsigned MaxMatch = 258;
  localparam int unsigned WindowBytes = 16384;
  localparam int unsigned HashBanks = 16;
  localparam int unsigned HashRows = 1024;
  localparam int unsigned HashWays = 2;
  localparam int unsigned BlockMaxBytes = 65536;
  localparam int unsigned BlockMaxTokens = 16384;
  localparam int unsigned MatchLenW = 9;
  localparam int unsigned MatchDistW = 15;
  localparam int unsigned EffortW = 3;
  localparam int unsigned EffortMax = 4;
  localparam int unsigned DeepMaxDist = 16368;

  // Deflate alphabets
  localparam int unsigned NumLitLen = 286;
  localparam int unsigned NumDist = 30;
  localparam int unsigned NumCodeLen = 19;
  localparam int unsigned ClSymBits = 5;

  // Code-length symbols in header order, with entry 0 at the right
  localparam logic [NumCodeLen-1:0][ClSymBits-1:0] ClOrder = {
    5'd15,
    5'd1,
    5'd14,
    5'd2,
    5'd13,
    5'd3,
    5'd12,
    5'd4,
    5'd11,
    5'd5,
    5'd10,
    5'd6,
    5'd9,
    5'd7,
    5'd8,
    5'd0,
    5'd18,
    5'd17,
    5'd16
  };
  localparam int unsigned EobSym = 256;
  localparam int unsigned MaxCodeBits = 15;
  localparam int unsigned MaxClCodeBits = 7;
  localparam int unsigned LitLenSymW = 9;
  localparam int unsigned DistSymW = 5;
  localparam int unsigned FreqW = 17;
  localparam int unsigned CodeLenW = 4;
  localparam int unsigned BlockBitsW = 24;
  localparam int unsigned HdrWordW = 64;
  localparam int unsigned HdrBitsW = 13;

  // Decompressor geometry
  localparam int unsigned HistoryBytes = 32768;
  localparam int unsigned MaxDist = 32768;

  // Preset dictionaries, longest per direction
  localparam int unsigned CompDictMax = WindowBytes;
  localparam int unsigned DecompDictMax = HistoryBytes;
  localparam int unsigned DictLenW = $clog2(DecompDictMax + 1);

  // Stream contexts: a state block, then the history area with the history at its end
  localparam int unsigned CtxStateBytes = 64;
  localparam int unsigned CtxHistBytes = HistoryBytes;
  localparam int unsigned CtxBytes = CtxStateBytes + CtxHistBytes;
  localparam int unsigned CompHistMax = WindowBytes;
  localparam int unsigned DecompHistMax = HistoryBytes;
  localparam logic [31:0] CtxMagic = 32'h435a_4241;
  localparam logic [7:0] CtxVersion = 8'd1;

  // AXI IDs, reads
  typedef enum logic [AxiIdW-1:0] {
    RdIdSqe       = 4'd0,
    RdIdCompSrc   = 4'd1,
    RdIdDecompSrc = 4'd2,
    RdIdCompSrcSg = 4'd3,
    RdIdCompDstSg = 4'd4,
    RdIdDecSrcSg  = 4'd5,
    RdIdDecDstSg  = 4'd6,
    RdIdDecDict   = 4'd7
  } rd_id_e;

  // AXI IDs, writes
  typedef enum logic [AxiIdW-1:0] {
    WrIdCompOut   = 4'd0,
    WrIdDecompOut = 4'd1,
    WrIdRecord    = 4'd2,
    WrIdCompCtx   = 4'd3,
    WrIdDecompCtx = 4'd4
  } wr_id_e;

  // AXI response codes
  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } axi_resp_e;

  // Job opcodes
  typedef enum logic [7:0] {
    OpNop        = 8'h00,
    OpCompress   = 8'h01,
    OpDecompress = 8'h02
  } opcode_e;

  // Stream framing
  typedef enum logic [1:0] {
    FrameRaw  = 2'd0,
    FrameZlib = 2'd1,
    FrameGzip = 2'd2,
    FrameRsvd = 2'd3
  } framing_e;

  // Completion error codes
  typedef enum logic [7:0] {
    ErrNone          = 8'h00,
    // descriptor
    ErrDescOpcode    = 8'h01,
    ErrDescField     = 8'h02,
    // memory traffic
    ErrSrcRead       = 8'h10,
    ErrSgRead        = 8'h11,
    ErrDstWrite      = 8'h12,
    ErrDstOverflow   = 8'h13,
    ErrSgShort       = 8'h14,
    ErrDictRead      = 8'h15,
    ErrCtx           = 8'h16,
    // integrity
    ErrEccUncorr     = 8'h20,
    ErrParity        = 8'h21,
    ErrVerify        = 8'h22,
    // stream checks
    ErrBlockType     = 8'h30,
    ErrStoredLen     = 8'h31,
    ErrTooManySyms   = 8'h32,
    ErrClOversub     = 8'h33,
    ErrClIncomplete  = 8'h34,
    ErrBadRepeat     = 8'h35,
    ErrNoEob         = 8'h36,
    ErrLitOversub    = 8'h37,
    ErrLitIncomplete = 8'h38,
    ErrDistOversub   = 8'h39,
    ErrDistIncompl   = 8'h3a,
    ErrLitLenSym     = 8'h3b,
    ErrDistSym       = 8'h3c,
    ErrDistTooFar    = 8'h3d,
    ErrTruncated     = 8'h3e,
    ErrZlibHeader    = 8'h3f,
    ErrZlibDict      = 8'h40,
    ErrGzipHeader    = 8'h41,
    ErrGzipHcrc      = 8'h42,
    ErrChecksum      = 8'h43,
    ErrIsize         = 8'h44
  } err_e;

  // Queue error causes
  typedef enum logic [3:0] {
    QerrNone       = 4'd0,
    QerrSqeRead    = 4'd1,
    QerrCqeWrite   = 4'd2,
    QerrRingConfig = 4'd3,
    QerrSqDoorbell = 4'd4,
    QerrCqDoorbell = 4'd5
  } qerr_e;

  typedef logic [TagW-1:0] tag_t;
  typedef logic [EffortW-1:0] effort_t;
  typedef logic [AxiAddrW-1:0] addr_t;
  typedef logic [LenW-1:0] len_t;

  // Job descriptor flags
  typedef struct packed {
    logic [1:0] reserved;
    logic       more;
    logic       cont;
    logic       dict;
    logic       verify;
    logic       dst_sg;
    logic       src_sg;
  } desc_flags_t;

  // Job descriptor, 64 bytes, byte 0 in the low bits
  // Bytes 40 to 47 hold dict_addr for a dict job and ctx_in_addr for a cont job
  typedef struct packed {
    logic [31:0] stream_seq;
    addr_t       ctx_out_addr;
    logic [31:0] dict_len;
    addr_t       load_addr;
    logic [15:0] reserved_dst;
    logic [15:0] dst_sg_count;
    len_t        dst_len;
    addr_t       dst_addr;
    logic [15:0] reserved_src;
    logic [15:0] src_sg_count;
    len_t        src_len;
    addr_t       src_addr;
    logic [31:0] job_id;
    logic [10:0] reserved_ctl;
    effort_t     effort;
    framing_e    framing;
    desc_flags_t flags;
    opcode_e     opcode;
  } desc_t;

  // Scatter-gather entry, 16 bytes
  typedef struct packed {
    logic [31:0] reserved;
    len_t        len;
    addr_t       addr;
  } sg_entry_t;

  // Completion record, 32 bytes
  typedef struct packed {
    logic        phase;
    logic [30:0] reserved_hi;
    logic [15:0] reserved_mid;
    logic [15:0] sq_head;
    logic [31:0] adler32;
    logic [31:0] crc32;
    len_t        bytes_produced;
    len_t        bytes_consumed;
    logic [7:0]  reserved_st;
    logic [7:0]  qid;
    opcode_e     opcode;
    err_e        err;
    logic [31:0] job_id;
  } cqe_t;

  // Buffer named by a job, plain or scatter-gather
  typedef struct packed {
    tag_t                tag;
    addr_t               addr;
    len_t                len;
    logic                sg;
    logic [SgCountW-1:0] sg_count;
  } buf_req_t;

  // Byte stream beat, bytes packed from byte 0, full except the last
  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [BeatCntW-1:0] nbytes;
    logic                last;
    err_e                err;
  } beat_t;

  // Destination extent from a scatter-gather walk
  typedef struct packed {
    addr_t addr;
    len_t  len;
    logic  last;
    err_e  err;
  } extent_t;

  // Write client result, once every response is in
  typedef struct packed {
    tag_t tag;
    err_e err;
    len_t bytes_written;
  } wr_done_t;

  // Preset dictionary of a job, a flat buffer; len 0 means none
  typedef struct packed {
    addr_t               addr;
    logic [DictLenW-1:0] len;
  } dict_ref_t;

  // Context state block, 64 bytes, byte 0 in the low bits
  typedef struct packed {
    logic [31:0]  crc;
    logic [175:0] reserved;
    logic [7:0]   bits;
    logic [7:0]   bit_count;
    logic [31:0]  hist_adler32;
    logic [63:0]  total_len;
    logic [31:0]  adler32;
    logic [31:0]  crc32;
    logic [31:0]  hist_len;
    logic [31:0]  seq;
    logic [7:0]   flags;
    logic [7:0]   framing;
    logic [7:0]   direction;
    logic [7:0]   version;
    logic [31:0]  magic;
  } ctx_state_t;

  localparam int unsigned CtxFlagEnded = 0;

  // Stream fields of a datapath job. The history of a cont job travels as its dictionary.
  typedef struct packed {
    logic        cont;
    logic        more;
    logic        save;
    addr_t       ctx_addr;
    logic [31:0] crc32;
    logic [31:0] adler32;
    logic [63:0] total_len;
    logic [31:0] hist_adler32;
    logic [2:0]  bit_count;
    logic [6:0]  bits;
  } stream_t;

  // Context history save, from the unit that holds the history to the write engine
  typedef struct packed {
    tag_t                tag;
    addr_t               addr;
    logic [DictLenW-1:0] len;
  } ctx_req_t;

  // What a stream job leaves for the next one
  typedef struct packed {
    logic [63:0]         total_len;
    logic [DictLenW-1:0] hist_len;
    logic [31:0]         hist_adler32;
    logic                ended;
    logic [2:0]          bit_count;
    logic [6:0]          bits;
  } stream_end_t;

  // Compressor source with the dictionary read ahead of it
  typedef struct packed {
    buf_req_t  src;
    dict_ref_t dict;
  } csrc_req_t;

  // Compress job
  typedef struct packed {
    tag_t      tag;
    framing_e  framing;
    effort_t   effort;
    logic      verify;
    len_t      src_len;
    dict_ref_t dict;
    stream_t   stream;
  } cjob_t;

  // Decompress job
  typedef struct packed {
    tag_t      tag;
    framing_e  framing;
    len_t      src_len;
    len_t      dst_len;
    dict_ref_t dict;
    stream_t   stream;
  } djob_t;

  // Datapath result for one job
  typedef struct packed {
    tag_t        tag;
    err_e        err;
    len_t        bytes_consumed;
    len_t        bytes_produced;
    logic [31:0] crc32;
    logic [31:0] adler32;
    stream_end_t stream;
  } job_done_t;

  // Match start inside a group
  typedef struct packed {
    logic                  valid;
    logic [LaneW-1:0]      lane;
    logic [MatchLenW-1:0]  len;
    logic [MatchDistW-1:0] distance;
  } lz_match_t;

  // Match finder output, one 8-byte group
  typedef struct packed {
    tag_t                           tag;
    logic [Lanes*8-1:0]             bytes;
    logic [LaneW:0]                 nbytes;
    logic [Lanes-1:0]               lit_mask;
    lz_match_t [MaxMatchStarts-1:0] starts;
    logic                           block_last;
    logic                           job_last;
    err_e                           err;
  } lz_group_t;

  // Block handed from the token buffer to the tree builder
  typedef struct packed {
    tag_t                            tag;
    logic                            hist_bank;
    logic                            final_block;
    err_e                            err;
    framing_e                        framing;
    logic [$clog2(BlockMaxBytes):0]  raw_len;
    logic [$clog2(BlockMaxTokens):0] tokens;
  } blk_info_t;

  // Code table entry, code stored bit-reversed (first bit sent in bit 0)
  typedef struct packed {
    logic [CodeLenW-1:0]    len;
    logic [MaxCodeBits-1:0] code;
  } code_t;

  typedef enum logic [1:0] {
    CbLitLen = 2'd0,
    CbDist   = 2'd1,
    CbHeader = 2'd2
  } cb_kind_e;

  // Code bank write from the tree builder
  typedef struct packed {
    logic                bank;
    cb_kind_e            kind;
    logic [8:0]          addr;
    logic [HdrWordW-1:0] data;
  } cb_wr_t;

  // Code bank completion from the tree builder
  typedef struct packed {
    logic                  bank;
    blk_info_t             blk;
    logic [HdrBitsW-1:0]   hdr_bits;
    logic [BlockBitsW-1:0] fixed_bits;
    logic [BlockBitsW-1:0] dyn_bits;
  } cb_done_t;

  // ECC injection and events
  typedef struct packed {
    logic single;
    logic dual;
  } ecc_inj_t;

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
  } ecc_evt_t;

  typedef enum logic [2:0] {
    MemWindow  = 3'd0,
    MemHash    = 3'd1,
    MemRaw     = 3'd2,
    MemMatch   = 3'd3,
    MemHistory = 3'd4,
    MemDecTab  = 3'd5,
    MemLink    = 3'd6
  } mem_id_e;

  // Memories with counters of their own, and memories that take an injection. The links have
  // no counters, because their events are counted with the hash banks.
  localparam int unsigned NumMemIds = 6;
  localparam int unsigned NumInjIds = 7;

endpackage
