// DMA source read client

module abz_dma_rd_src
  import abz_pkg::*;
  import abz_dma_pkg::*;
#(
    parameter int unsigned DataDepth = 64,
    parameter int unsigned InfoDepth = 32,
    parameter int unsigned ListDepth = 8
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      req_valid_i,
    output logic                      req_ready_o,
    input  buf_req_t                  req_i,
    // dictionary read as its own stream ahead of the buffer, none when its length is 0
    input  dict_ref_t                 dict_i,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output beat_t                     out_o,
    // source data reads
    output logic                      data_ar_req_o,
    input  logic                      data_ar_gnt_i,
    output burst_req_t                data_ar_o,
    input  logic                      data_r_valid_i,
    // list reads
    output logic                      list_ar_req_o,
    input  logic                      list_ar_gnt_i,
    output burst_req_t                list_ar_o,
    input  logic                      list_r_valid_i,
    input  logic                      r_err_i,
    input  logic       [AxiDataW-1:0] r_data_i,
    output logic                      data_idle_o,
    output logic                      list_idle_o
);

  `include "abz_assert.svh"
  `ABZ_ASSERT_RESET_SEEN

  logic    ext_valid;
  logic    ext_ready;
  extent_t ext;
  logic    ext_abandon;
  logic    walk_req_valid;
  logic    walk_ext_valid;
  extent_t walk_ext;
  logic    walk_busy_q;
  logic    dict_sent_q;
  logic    dict_valid;
  extent_t dict_ext;
  logic    chan_idle;

  // Hand the dictionary to the channel as a job of one extent, and the buffer to the walker
  // once the channel has it
  assign dict_valid     = req_valid_i && (dict_i.len != '0) && !dict_sent_q && !walk_busy_q;
  assign walk_req_valid = req_valid_i && ((dict_i.len == '0) || dict_sent_q);

  assign dict_ext.addr  = dict_i.addr;
  assign dict_ext.len   = len_t'(dict_i.len);
  assign dict_ext.last  = 1'b1;
  assign dict_ext.err   = ErrNone;

  // The dictionary goes in only while the walker is idle, so the two never drive the channel
  // together
  assign ext_valid      = dict_valid || walk_ext_valid;
  assign ext            = dict_valid ? dict_ext : walk_ext;

  // Follow the walker from its request to its last extent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_busy_q <= 1'b0;
      dict_sent_q <= 1'b0;
    end else begin
      if (walk_req_valid && req_ready_o) begin
        walk_busy_q <= 1'b1;
        dict_sent_q <= 1'b0;
      end else if (walk_ext_valid && ext_ready && walk_ext.last) begin
        walk_busy_q <= 1'b0;
      end
      if (dict_valid && ext_ready) begin
        dict_sent_q <= 1'b1;
      end
    end
  end

  abz_dma_sg_walk #(
      .ListDepth(ListDepth)
  ) u_walk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(walk_req_valid),
      .req_ready_o(req_ready_o),
      .req_i      (req_i),
      .ext_valid_o(walk_ext_valid),
      .ext_ready_i(ext_ready),
      .ext_o      (walk_ext),
      .stop_i     (ext_abandon),
      .ar_req_o   (list_ar_req_o),
      .ar_gnt_i   (list_ar_gnt_i),
      .ar_o       (list_ar_o),
      .r_valid_i  (list_r_valid_i),
      .r_err_i    (r_err_i),
      .r_data_i   (r_data_i),
      .idle_o     (list_idle_o)
  );

  abz_dma_rd_chan #(
      .DataDepth(DataDepth),
      .InfoDepth(InfoDepth),
      .ReadErr  (ErrSrcRead)
  ) u_data (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ext_valid_i  (ext_valid),
      .ext_ready_o  (ext_ready),
      .ext_i        (ext),
      .ext_dict_i   (dict_valid),
      .abort_i      (1'b0),
      .ext_abandon_o(ext_abandon),
      .ar_req_o     (data_ar_req_o),
      .ar_gnt_i     (data_ar_gnt_i),
      .ar_o         (data_ar_o),
      .r_valid_i    (data_r_valid_i),
      .r_err_i      (r_err_i),
      .r_data_i     (r_data_i),
      .out_valid_o  (out_valid_o),
      .out_ready_i  (out_ready_i),
      .out_o        (out_o),
      .idle_o       (chan_idle)
  );

  assign data_idle_o = chan_idle && !dict_sent_q;

  `ABZ_ASSERT_HANDSHAKE(OutHold_A, out_valid_o, out_ready_i, out_o)
  `ABZ_ASSERT_HANDSHAKE(ExtHold_A, ext_valid, ext_ready, ext)
  `ABZ_ASSERT(DictAlone_A, dict_valid |-> !walk_ext_valid)
  `ABZ_ASSERT(ReqHold_A, req_valid_i && !req_ready_o |=> req_valid_i && $stable({req_i, dict_i}))

endmodule
