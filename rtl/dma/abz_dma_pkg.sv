// DMA engine definitions

package abz_dma_pkg;

  import abz_pkg::*;

  localparam int unsigned NumRdClients = 8;
  localparam int unsigned NumWrClients = 5;
  localparam int unsigned BeatOffW = $clog2(BeatBytes);
  localparam int unsigned BurstOffW = $clog2(BurstBytes);
  localparam int unsigned BurstBytesW = $clog2(BurstBytes + 1);
  localparam int unsigned BurstLenW = $clog2(BurstBeats);
  localparam int unsigned MaxWrOutstanding = 16;
  localparam int unsigned MaxDictRdOutstanding = 8;

  // Burst request from a channel to the arbiter
  typedef struct packed {
    addr_t                addr;
    logic [BurstLenW-1:0] len;
  } burst_req_t;

  // Read burst bookkeeping, one per burst or job terminator
  typedef struct packed {
    logic [BeatOffW-1:0]    lo;
    logic [BurstBytesW-1:0] bytes;
    logic                   job_end;
    logic                   term;
    // a terminator's result, or the code that a failed beat of the burst reports
    err_e                   err;
  } rd_info_t;

  // Memory beat trimmed to the bytes of the stream
  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [BeatOffW-1:0] lo;
    logic [BeatCntW-1:0] nbytes;
    logic                last;
    logic                term;
    err_e                err;
  } rd_item_t;

  // Buffered R beat
  typedef struct packed {
    logic                err;
    logic [AxiDataW-1:0] data;
  } rd_beat_t;

  // Write data beat
  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } wr_beat_t;

  // Closed burst or job end, from the stream side of a write channel
  typedef struct packed {
    logic                   job_end;
    addr_t                  addr;
    logic [BurstLenW-1:0]   len;
    logic [BurstBytesW-1:0] bytes;
    tag_t                   tag;
    err_e                   err;
  } wr_burst_t;

  // Burst or job end awaiting write responses
  typedef struct packed {
    logic                   job_end;
    logic                   dropped;
    logic [BurstBytesW-1:0] bytes;
    tag_t                   tag;
    err_e                   err;
  } wr_track_t;

  // Write data order entry
  typedef struct packed {
    logic [$clog2(NumWrClients)-1:0] client;
    logic [BurstLenW-1:0]            len;
    logic                            drop;
  } wr_order_t;

endpackage
