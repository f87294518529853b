// AXI4 read memory model for the loader tests

module spad_axi_mem #(
    parameter int BEATS = 32768,
    parameter int LAT_MAX = 40,
    parameter int AR_WAIT_MAX = 8,
    parameter int GAP_MAX = 3,
    parameter int READY_PCT = 60,
    parameter int GAP_PCT = 25
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] arid,
    input logic [31:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic arvalid,
    output logic arready,
    output logic [3:0] rid,
    output logic [127:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,
    output logic rvalid,
    input logic rready
);

  typedef struct {
    int beat;
    int len;
    longint due;
  } burst_t;

  logic [127:0] mem[BEATS];

  // Error injection, set by the testbench
  int err_beat = -1;
  logic [1:0] err_resp = 2'b10;

  // Statistics for the testbench
  int bursts = 0;
  int beats_sent = 0;
  int outstanding = 0;
  int max_outstanding = 0;

  burst_t queue[$];
  burst_t head;
  bit busy;
  int left;
  int beat;
  int ar_wait;
  int gap;
  longint cycle;

  task automatic fail(string reason);
    $display("TEST FAILED: memory model, %s", reason);
    $fatal(1, "%s", reason);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue.delete();
      busy = 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rresp <= 2'b00;
      rid <= 4'd0;
      outstanding = 0;
      ar_wait = 0;
      gap = 0;
      cycle = 0;
    end else begin
      cycle = cycle + 1;

      // Accept a burst
      if (arvalid && arready) begin
        burst_t burst;
        if (arsize != 3'd4 || arburst != 2'b01) fail("burst is not INCR of 16-byte beats");
        if (araddr[3:0] != 4'd0) fail("unaligned burst address");
        if ((araddr & 32'hFFF) + (arlen + 1) * 16 > 4096) fail("burst crosses 4 KB");
        if (araddr / 16 + arlen + 1 > BEATS) fail("burst outside the memory");
        burst.beat = araddr / 16;
        burst.len  = arlen + 1;
        burst.due  = cycle + 1 + $urandom_range(LAT_MAX);
        queue.push_back(burst);
        bursts = bursts + 1;
        outstanding = outstanding + 1;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end

      // Ready after a random wait that is bounded
      ar_wait = arvalid && !arready ? ar_wait + 1 : 0;
      arready <= ($urandom_range(99) < READY_PCT) || (ar_wait >= AR_WAIT_MAX);

      // Take the beat on offer
      if (rvalid && rready) begin
        beats_sent = beats_sent + 1;
        beat = beat + 1;
        left = left - 1;
        if (left == 0) begin
          busy = 1'b0;
          outstanding = outstanding - 1;
        end
      end

      // Offer the next beat, in order, with bounded random gaps
      if (!(rvalid && !rready)) begin
        if (!busy && queue.size() > 0 && queue[0].due <= cycle) begin
          head = queue.pop_front();
          beat = head.beat;
          left = head.len;
          busy = 1'b1;
        end
        if (busy && ($urandom_range(99) >= GAP_PCT || gap >= GAP_MAX)) begin
          rvalid <= 1'b1;
          rdata  <= mem[beat];
          rlast  <= left == 1;
          rresp  <= (beat == err_beat) ? err_resp : 2'b00;
          gap = 0;
        end else begin
          rvalid <= 1'b0;
          if (busy) gap = gap + 1;
        end
      end
    end
  end

endmodule
