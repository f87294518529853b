// Memory-sourced window input

module pkd_seq_src #(
    parameter integer BANK_WORDS = 256,
    parameter integer IDX_W      = 16
) (
    clk,
    rst_n,
    seq_clr,
    spad_src_hold,
    spad_src_run,
    spad_src_valid,
    spad_src_data,
    spad_src_tag,
    spad_src_tail,
    spad_src_last,
    seq_src_ready,
    geo_segw,
    geo_nseg,
    seq_fetched,
    seq_in_wd_valid,
    seq_in_wd_data,
    seq_in_wd_tag,
    seq_in_wd_type,
    seq_in_wd_desc,
    seq_in_wd_fs,
    seq_in_wd_fl,
    seq_in_wd_mark,
    seq_in_end,
    seq_in_busy,
    seq_rec_valid,
    seq_rec_held,
    seq_mx_wd_valid,
    seq_mx_wd_data,
    seq_mx_wd_tag,
    seq_mx_wd_type,
    seq_mx_wd_desc,
    seq_mx_wd_fs,
    seq_mx_wd_fl,
    seq_mx_wd_mark,
    seq_mx_wd_tail,
    seq_mx_end,
    seq_mx_busy,
    seq_src_geo,
    seq_src_clr,
    seq_src_hold,
    seq_src_free,
    seq_evt_src_err
);

  `include "pkd_defs.vh"

  localparam integer BANK_AW = $clog2(BANK_WORDS);
  localparam integer SLOT_W = BANK_AW + 2;

  // Run states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETTLE = 3'd1;
  localparam [2:0] ST_FEED = 3'd2;
  localparam [2:0] ST_END = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_POST = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire seq_clr;

  // Run control and stream words from the scratchpad
  input wire spad_src_hold;
  input wire spad_src_run;
  input wire spad_src_valid;
  input wire [63:0] spad_src_data;
  input wire spad_src_tag;
  input wire spad_src_tail;
  input wire spad_src_last;
  output wire seq_src_ready;

  // Ring state
  input wire [4:0] geo_segw;
  input wire [SLOT_W:0] geo_nseg;
  input wire [IDX_W-1:0] seq_fetched;

  // Live words from the input stage
  input wire seq_in_wd_valid;
  input wire [63:0] seq_in_wd_data;
  input wire [3:0] seq_in_wd_tag;
  input wire [3:0] seq_in_wd_type;
  input wire [3:0] seq_in_wd_desc;
  input wire seq_in_wd_fs;
  input wire seq_in_wd_fl;
  input wire [3:0] seq_in_wd_mark;
  input wire seq_in_end;
  input wire seq_in_busy;
  input wire seq_rec_valid;
  input wire seq_rec_held;

  // Words to the store writer
  output wire seq_mx_wd_valid;
  output wire [63:0] seq_mx_wd_data;
  output wire [3:0] seq_mx_wd_tag;
  output wire [3:0] seq_mx_wd_type;
  output wire [3:0] seq_mx_wd_desc;
  output wire seq_mx_wd_fs;
  output wire seq_mx_wd_fl;
  output wire [3:0] seq_mx_wd_mark;
  output wire seq_mx_wd_tail;
  output wire seq_mx_end;
  output wire seq_mx_busy;

  // Geometry mode, clear, live start hold and events
  output wire seq_src_geo;
  output reg seq_src_clr;
  output wire seq_src_hold;
  output wire seq_src_free;
  output reg [PKD_EVT_W-1:0] seq_evt_src_err;

  reg [2:0] src_state;
  reg [1:0] src_settle;
  reg [4:0] src_off;
  reg [IDX_W-1:0] src_seg;
  reg src_first;

  // Pace the words so that the writer never drops a segment
  wire [IDX_W-1:0] src_occ = src_seg - seq_fetched;
  wire src_full = !src_occ[IDX_W-1] && (src_occ >= {{(IDX_W - SLOT_W - 1) {1'b0}}, geo_nseg});
  assign seq_src_ready = (src_state == ST_FEED) && !seq_clr && ((src_off != 5'd0) || !src_full);
  wire src_word = spad_src_valid && seq_src_ready;

  // Step through the run, with a settled clear on entry and on exit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_state   <= ST_IDLE;
      src_settle  <= 2'd0;
      seq_src_clr <= 1'b0;
    end else begin
      seq_src_clr <= 1'b0;
      case (src_state)
        ST_IDLE: begin
          if (spad_src_run) begin
            src_state  <= ST_SETTLE;
            src_settle <= 2'd3;
          end
        end
        ST_SETTLE: begin
          if (src_settle != 2'd0) begin
            src_settle <= src_settle - 2'd1;
          end else begin
            seq_src_clr <= 1'b1;
            src_state   <= ST_FEED;
          end
        end
        ST_FEED: begin
          if (src_word && spad_src_last) begin
            src_state <= ST_END;
          end
        end
        ST_END: begin
          if (seq_clr) begin
            src_state  <= spad_src_run ? ST_WAIT : ST_POST;
            src_settle <= 2'd3;
          end
        end
        ST_WAIT: begin
          if (!spad_src_run) begin
            src_state  <= ST_POST;
            src_settle <= 2'd3;
          end
        end
        default: begin
          if (src_settle != 2'd0) begin
            src_settle <= src_settle - 2'd1;
          end else begin
            seq_src_clr <= 1'b1;
            src_state   <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // Count words and segments as the writer will
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_off   <= 5'd0;
      src_seg   <= {IDX_W{1'b0}};
      src_first <= 1'b1;
    end else if (seq_clr) begin
      src_off   <= 5'd0;
      src_seg   <= {IDX_W{1'b0}};
      src_first <= 1'b1;
    end else if (src_word) begin
      src_first <= 1'b0;
      if (src_off == geo_segw - 5'd1) begin
        src_off <= 5'd0;
        src_seg <= src_seg + 1'b1;
      end else begin
        src_off <= src_off + 5'd1;
      end
    end
  end

  // Select the word source
  wire src_on = (src_state != ST_IDLE);
  assign seq_mx_wd_valid = src_on ? src_word : seq_in_wd_valid;
  assign seq_mx_wd_data  = src_on ? spad_src_data : seq_in_wd_data;
  assign seq_mx_wd_tag   = src_on ? {4{spad_src_tag}} : seq_in_wd_tag;
  assign seq_mx_wd_type  = src_on ? {PKD_TYPE_DATA, PKD_TYPE_DATA} : seq_in_wd_type;
  assign seq_mx_wd_desc  = src_on ? 4'd0 : seq_in_wd_desc;
  assign seq_mx_wd_fs    = src_on ? src_first : seq_in_wd_fs;
  assign seq_mx_wd_fl    = !src_on && seq_in_wd_fl;
  assign seq_mx_wd_mark  = src_on ? 4'd0 : seq_in_wd_mark;
  assign seq_mx_wd_tail  = src_on && spad_src_tail;
  assign seq_mx_end      = src_on ? (src_state == ST_END) : seq_in_end;
  assign seq_mx_busy     = src_on || seq_in_busy;

  assign seq_src_geo     = (src_state != ST_IDLE) && (src_state != ST_POST);
  assign seq_src_hold    = src_on || spad_src_hold || spad_src_run;
  assign seq_src_free    = !seq_in_busy && !src_on;

  // Count every window that takes a sample of a failed burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_evt_src_err <= {PKD_EVT_W{1'b0}};
    end else begin
      seq_evt_src_err <= {{(PKD_EVT_W - 1) {1'b0}}, seq_src_geo && seq_rec_valid && seq_rec_held};
    end
  end

endmodule
