// zlib and gzip header parser

`include "abz_assert.svh"

module abz_inf_frame
  import abz_pkg::*;
  import abz_inflate_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic                   abort_i,
    input  framing_e               framing_i,
    input  logic                   dict_i,
    input  logic     [       63:0] bits_i,
    input  logic     [WinCntW-1:0] nbits_i,
    output logic                   busy_o,
    output logic                   wait_o,
    output logic     [        6:0] consume_o,
    output logic                   done_o,
    output err_e                   err_o,
    output logic                   fdict_o,
    output logic     [       31:0] dictid_o
);

  `ABZ_ASSERT_RESET_SEEN
  localparam int unsigned GzFixedBytes = 10;

  typedef enum logic [3:0] {
    FrIdle,
    FrZlibHdr,
    FrZlibDict,
    FrGzMagic,
    FrGzFixed,
    FrGzXlen,
    FrGzExtra,
    FrGzName,
    FrGzComment,
    FrGzHcrcWait,
    FrGzHcrc
  } frame_state_e;

  frame_state_e        state_q;
  frame_state_e        state_d;
  logic         [15:0] count_q;
  logic         [15:0] count_d;
  logic         [ 4:1] flags_q;
  logic         [ 4:1] flags_d;
  logic         [ 1:0] hcrc_wait_q;
  logic                hcrc_valid;
  logic         [ 3:0] hcrc_nbytes;
  logic         [31:0] hcrc_value;
  logic                unused_hcrc;
  logic         [ 3:0] take_bytes;
  logic                fdict_q;
  logic         [31:0] dictid_q;

  abz_crc32 u_hcrc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (start_i),
      .seed_i  (32'd0),
      .valid_i (hcrc_valid),
      .data_i  (bits_i),
      .nbytes_i(hcrc_nbytes),
      .crc32_o (hcrc_value)
  );

  // The header check keeps only the low half of the CRC
  assign unused_hcrc = ^hcrc_value[31:16];

  // Multiple of 31 test on a 16-bit value, by folding 32 into 1
  function automatic logic mod31_zero(input logic [15:0] value);
    logic [10:0] fold1;
    logic [ 6:0] fold2;
    logic [ 5:0] fold3;
    fold1 = 11'(value[4:0]) + 11'(value[9:5]) + 11'(value[14:10]) + 11'(value[15]);
    fold2 = 7'(fold1[4:0]) + 7'(fold1[9:5]) + 7'(fold1[10]);
    fold3 = 6'(fold2[4:0]) + 6'(fold2[6:5]);
    return (fold3 == 6'd0) || (fold3 == 6'd31) || (fold3 == 6'd62);
  endfunction

  // Next gzip field after the one just finished
  function automatic frame_state_e gz_next(input frame_state_e finished, input logic [4:1] flags);
    frame_state_e next;
    next = FrIdle;
    if (flags[1]) next = FrGzHcrcWait;
    if (flags[4] && finished inside {FrGzFixed, FrGzXlen, FrGzExtra, FrGzName}) begin
      next = FrGzComment;
    end
    if (flags[3] && finished inside {FrGzFixed, FrGzXlen, FrGzExtra}) next = FrGzName;
    if (flags[2] && finished == FrGzFixed) next = FrGzXlen;
    return next;
  endfunction

  always_comb begin
    state_d     = state_q;
    count_d     = count_q;
    flags_d     = flags_q;
    consume_o   = '0;
    done_o      = 1'b0;
    err_o       = ErrNone;
    wait_o      = 1'b0;
    hcrc_valid  = 1'b0;
    hcrc_nbytes = '0;
    take_bytes  = '0;

    unique case (state_q)
      FrIdle: ;

      FrZlibHdr: begin
        wait_o = nbits_i < WinCntW'(16);
        if (!wait_o) begin
          consume_o = 7'd16;
          if (!mod31_zero(
                  {bits_i[7:0], bits_i[15:8]}
              ) || bits_i[3:0] != 4'd8 || bits_i[7:4] > 4'd7) begin
            err_o   = ErrZlibHeader;
            state_d = FrIdle;
          end else begin
            state_d = bits_i[13] ? FrZlibDict : FrIdle;
          end
        end
      end

      // The dictionary identifier is read before a job without a dictionary fails, as zlib's
      // inflate does
      FrZlibDict: begin
        wait_o = nbits_i < WinCntW'(32);
        if (!wait_o) begin
          consume_o = 7'd32;
          if (!dict_i) err_o = ErrZlibDict;
          state_d = FrIdle;
        end
      end

      FrGzMagic: begin
        wait_o = nbits_i < WinCntW'(16);
        if (!wait_o) begin
          consume_o   = 7'd16;
          hcrc_valid  = 1'b1;
          hcrc_nbytes = 4'd2;
          count_d     = 16'd2;
          if (bits_i[15:0] != 16'h8b1f) begin
            err_o   = ErrGzipHeader;
            state_d = FrIdle;
          end else begin
            state_d = FrGzFixed;
          end
        end
      end

      FrGzFixed: begin
        wait_o = nbits_i < WinCntW'(8);
        if (!wait_o) begin
          consume_o   = 7'd8;
          hcrc_valid  = 1'b1;
          hcrc_nbytes = 4'd1;
          count_d     = count_q + 16'd1;
          if (count_q == 16'd3) flags_d = bits_i[4:1];
          if ((count_q == 16'd2 && bits_i[7:0] != 8'd8) ||
              (count_q == 16'd3 && bits_i[7:5] != 3'd0)) begin
            err_o   = ErrGzipHeader;
            state_d = FrIdle;
          end else if (count_q == 16'(GzFixedBytes - 1)) begin
            state_d = gz_next(FrGzFixed, flags_q);
          end
        end
      end

      FrGzXlen: begin
        wait_o = nbits_i < WinCntW'(16);
        if (!wait_o) begin
          consume_o   = 7'd16;
          hcrc_valid  = 1'b1;
          hcrc_nbytes = 4'd2;
          count_d     = bits_i[15:0];
          state_d     = (bits_i[15:0] == '0) ? gz_next(FrGzExtra, flags_q) : FrGzExtra;
        end
      end

      FrGzExtra: begin
        take_bytes = (nbits_i >= WinCntW'(64)) ? 4'd8 : 4'(nbits_i >> 3);
        if (16'(take_bytes) > count_q) take_bytes = 4'(count_q);
        wait_o = (take_bytes == '0);
        if (!wait_o) begin
          consume_o   = 7'({take_bytes, 3'd0});
          hcrc_valid  = 1'b1;
          hcrc_nbytes = take_bytes;
          count_d     = count_q - 16'(take_bytes);
          if (count_q == 16'(take_bytes)) state_d = gz_next(FrGzExtra, flags_q);
        end
      end

      FrGzName, FrGzComment: begin
        wait_o = nbits_i < WinCntW'(8);
        if (!wait_o) begin
          consume_o   = 7'd8;
          hcrc_valid  = 1'b1;
          hcrc_nbytes = 4'd1;
          if (bits_i[7:0] == 8'd0) state_d = gz_next(state_q, flags_q);
        end
      end

      // Wait out the checksum latency
      FrGzHcrcWait: begin
        if (hcrc_wait_q == 2'd2) state_d = FrGzHcrc;
      end

      FrGzHcrc: begin
        wait_o = nbits_i < WinCntW'(16);
        if (!wait_o) begin
          consume_o = 7'd16;
          state_d   = FrIdle;
          if (bits_i[15:0] != hcrc_value[15:0]) err_o = ErrGzipHcrc;
        end
      end

      default: state_d = FrIdle;
    endcase

    done_o = (state_q != FrIdle) && (state_d == FrIdle);
    if (abort_i) state_d = FrIdle;

    if (start_i) begin
      unique case (framing_i)
        FrameZlib: state_d = FrZlibHdr;
        FrameGzip: state_d = FrGzMagic;
        default:   state_d = FrIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FrIdle;
      count_q     <= '0;
      flags_q     <= '0;
      hcrc_wait_q <= '0;
    end else begin
      state_q     <= state_d;
      count_q     <= count_d;
      flags_q     <= flags_d;
      hcrc_wait_q <= (state_q == FrGzHcrcWait) ? hcrc_wait_q + 2'd1 : 2'd0;
    end
  end

  // Keep FDICT and the big-endian DICTID for the decoder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fdict_q  <= 1'b0;
      dictid_q <= '0;
    end else if (start_i) begin
      fdict_q  <= 1'b0;
      dictid_q <= '0;
    end else if (state_q == FrZlibDict && !wait_o) begin
      fdict_q  <= 1'b1;
      dictid_q <= {bits_i[7:0], bits_i[15:8], bits_i[23:16], bits_i[31:24]};
    end
  end

  assign fdict_o  = fdict_q;
  assign dictid_o = dictid_q;
  assign busy_o   = (state_q != FrIdle);

  // Checks
  `ABZ_ASSERT(FrameStartIdle_A, start_i |-> state_q == FrIdle)
  `ABZ_ASSERT(FrameConsumeFits_A, consume_o != '0 |-> WinCntW'(consume_o) <= nbits_i)
  `ABZ_ASSERT(FrameErrOnlyAtEnd_A, err_o != ErrNone |-> done_o)
  `ABZ_ASSERT_KNOWN(FrameStateKnown_A, state_q)

endmodule
