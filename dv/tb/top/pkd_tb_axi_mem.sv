// AXI4 memory model

module pkd_tb_axi_mem #(
    parameter integer ADDR_W = 32,
    parameter integer DATA_W = 128,
    parameter integer ID_W = 4,
    parameter integer MAX_READS = 8
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [    ID_W-1:0] m_axi_awid,
    input  logic [  ADDR_W-1:0] m_axi_awaddr,
    input  logic [         7:0] m_axi_awlen,
    input  logic [         2:0] m_axi_awsize,
    input  logic [         1:0] m_axi_awburst,
    input  logic                m_axi_awvalid,
    output logic                m_axi_awready,
    input  logic [  DATA_W-1:0] m_axi_wdata,
    input  logic [DATA_W/8-1:0] m_axi_wstrb,
    input  logic                m_axi_wlast,
    input  logic                m_axi_wvalid,
    output logic                m_axi_wready,
    output logic [    ID_W-1:0] m_axi_bid,
    output logic [         1:0] m_axi_bresp,
    output logic                m_axi_bvalid,
    input  logic                m_axi_bready,
    input  logic [    ID_W-1:0] m_axi_arid,
    input  logic [  ADDR_W-1:0] m_axi_araddr,
    input  logic [         7:0] m_axi_arlen,
    input  logic [         2:0] m_axi_arsize,
    input  logic [         1:0] m_axi_arburst,
    input  logic                m_axi_arvalid,
    output logic                m_axi_arready,
    output logic [    ID_W-1:0] m_axi_rid,
    output logic [  DATA_W-1:0] m_axi_rdata,
    output logic [         1:0] m_axi_rresp,
    output logic                m_axi_rlast,
    output logic                m_axi_rvalid,
    input  logic                m_axi_rready
);

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BEAT_SHIFT = $clog2(BEAT_BYTES);

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    int                len;
    longint            due;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
  } beat_t;

  typedef struct {
    logic [ADDR_W-1:0] lo;
    logic [ADDR_W-1:0] hi;
    logic [1:0]        resp;
  } error_t;

  // Contents, one word per beat address
  logic [DATA_W-1:0] mem[longint];

  // Timing knobs
  int latency_min = 4;
  int latency_max = 40;
  int ready_percent = 70;
  int valid_percent = 80;
  // Write channels take ready_percent unless this is set (0 to 100)
  int write_ready_percent = -1;
  // The address channel takes the write channel's figure unless this is set (0 to 100)
  int aw_ready_percent = -1;
  // Write responses take the read latency unless these are set
  int b_latency_min = -1;
  int b_latency_max = -1;
  // Take write data before its address, up to write_buffer beats ahead
  bit write_early = 1'b0;
  int write_buffer = 32;

  // Error ranges
  error_t errors[$];

  // Traffic log
  longint read_bursts = 0;
  longint read_beats = 0;
  longint write_bursts = 0;
  longint write_beats = 0;
  longint error_beats = 0;
  longint unloaded_beats = 0;
  int peak_reads = 0;
  // Write bursts whose first or last data beat was taken before their address
  longint data_ahead_bursts = 0;
  longint data_first_bursts = 0;
  int peak_write_buffer = 0;

  // Bursts in flight
  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  beat_t wbuf[$];
  int read_beat;
  int write_beat;
  // Address and data bursts taken, and the beat count of the data burst under way
  longint aw_taken = 0;
  longint w_started = 0;
  longint w_closed = 0;
  int w_open = 0;
  logic read_error;
  longint now = 0;

  // Load a $readmemh-style file of full beats, @ lines giving the beat address
  task automatic load(input string path);
    int file;
    string line;
    longint address;
    logic [DATA_W-1:0] word;
    int loaded;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open memory file %s", path);
      $fatal(1, "memory file");
    end
    address = 0;
    loaded  = 0;
    while ($fgets(
        line, file
    )) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      if (line.getc(0) == "@") begin
        void'($sscanf(line.substr(1, line.len() - 1), "%h", address));
      end else if ($sscanf(line, "%h", word) == 1) begin
        mem[address] = word;
        address++;
        loaded++;
      end
    end
    $fclose(file);
    $display("[mem] loaded %0d beats from %s", loaded, path);
  endtask

  // Answer every beat in [lo, hi] with the given response
  task automatic add_error(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi,
                           input logic [1:0] resp);
    error_t range;
    range.lo   = lo;
    range.hi   = hi;
    range.resp = resp;
    errors.push_back(range);
  endtask

  task automatic clear_errors();
    errors.delete();
  endtask

  task automatic set_timing(input int lat_min, input int lat_max, input int ready_pct,
                            input int valid_pct);
    latency_min   = lat_min;
    latency_max   = lat_max;
    ready_percent = ready_pct;
    valid_percent = valid_pct;
  endtask

  function automatic int write_ready();
    return (write_ready_percent >= 0) ? write_ready_percent : ready_percent;
  endfunction

  function automatic int aw_ready();
    return (aw_ready_percent >= 0) ? aw_ready_percent : write_ready();
  endfunction

  function automatic int response_delay();
    if (b_latency_min >= 0 && b_latency_max >= b_latency_min)
      return $urandom_range(b_latency_max, b_latency_min);
    return $urandom_range(latency_max, latency_min);
  endfunction

  task automatic bus_fault(input string what);
    $display("TEST FAILED: mem: %s (clock %0d)", what, now);
    $fatal(1, "axi memory");
  endtask

  // Store one write beat at its place in the burst
  task automatic store(input logic [ADDR_W-1:0] addr, input int beat, input logic [DATA_W-1:0] data,
                       input logic [DATA_W/8-1:0] strb);
    longint index;
    logic [DATA_W-1:0] word;
    index = longint'((addr >> BEAT_SHIFT) + ADDR_W'(beat));
    word  = mem.exists(index) ? mem[index] : '0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (strb[b]) word[8*b+:8] = data[8*b+:8];
    end
    mem[index] = word;
    write_beats++;
  endtask

  // Take one data beat into the oldest address that waits for data, and queue the response of a
  // burst that it completes
  task automatic take_beat(input beat_t beat);
    burst_t burst;
    if (beat.last != (write_beat == writes[0].len - 1))
      bus_fault($sformatf(
                "wlast %0d on beat %0d of a %0d-beat burst", beat.last, write_beat, writes[0].len));
    store(writes[0].addr, write_beat, beat.data, beat.strb);
    if (write_beat == writes[0].len - 1) begin
      burst = writes.pop_front();
      burst.due = now + response_delay();
      responses.push_back(burst);
      write_beat = 0;
    end else begin
      write_beat++;
    end
  endtask

  function automatic logic [1:0] response_at(input logic [ADDR_W-1:0] addr);
    foreach (errors[k]) begin
      if (addr >= errors[k].lo && addr <= errors[k].hi) return errors[k].resp;
    end
    return 2'b00;
  endfunction

  function automatic logic [DATA_W-1:0] word_at(input logic [ADDR_W-1:0] addr);
    longint index;
    index = longint'(addr >> BEAT_SHIFT);
    if (mem.exists(index)) return mem[index];
    unloaded_beats++;
    return '0;
  endfunction

  // Pick a read burst to serve, the oldest of a random ID among those that are due
  function automatic int pick_read();
    int heads[$];
    logic [(1<<ID_W)-1:0] seen;
    seen = '0;
    foreach (reads[k]) begin
      if (!seen[reads[k].id]) begin
        seen[reads[k].id] = 1'b1;
        if (reads[k].due <= now) heads.push_back(k);
      end
    end
    if (heads.size() == 0) return -1;
    return heads[$urandom_range(heads.size()-1)];
  endfunction

  int serving;

  always @(posedge clk or negedge rst_n) begin
    burst_t burst;
    beat_t  beat;
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      responses.delete();
      wbuf.delete();
      serving = -1;
      read_beat = 0;
      write_beat = 0;
      aw_taken = 0;
      w_started = 0;
      w_closed = 0;
      w_open = 0;
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_rlast <= 1'b0;
      m_axi_rid <= '0;
      m_axi_rdata <= '0;
      m_axi_rresp <= '0;
      m_axi_bvalid <= 1'b0;
      m_axi_bid <= '0;
      m_axi_bresp <= '0;
    end else begin
      now++;

      // Accept read addresses while the queue has room
      if (m_axi_arvalid && m_axi_arready) begin
        burst.id   = m_axi_arid;
        burst.addr = m_axi_araddr;
        burst.len  = int'(m_axi_arlen) + 1;
        burst.due  = now + $urandom_range(latency_max, latency_min);
        reads.push_back(burst);
        read_bursts++;
        if (reads.size() > peak_reads) peak_reads = reads.size();
      end
      m_axi_arready <= (reads.size() < MAX_READS) && ($urandom_range(99) < ready_percent);

      // Serve read data beat by beat, holding a beat until it is taken
      if (m_axi_rvalid && m_axi_rready) begin
        read_beats++;
        if (m_axi_rresp != 2'b00) error_beats++;
        if (m_axi_rlast) begin
          reads.delete(serving);
          serving   = -1;
          read_beat = 0;
        end else begin
          read_beat++;
        end
        m_axi_rvalid <= 1'b0;
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        if (serving < 0) serving = pick_read();
        if (serving >= 0 && ($urandom_range(99) < valid_percent)) begin
          burst = reads[serving];
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= burst.id;
          m_axi_rdata <= word_at(burst.addr + ADDR_W'(read_beat * BEAT_BYTES));
          m_axi_rresp <= response_at(burst.addr + ADDR_W'(read_beat * BEAT_BYTES));
          m_axi_rlast <= (read_beat == burst.len - 1);
        end
      end

      // Accept write addresses and data
      if (m_axi_awvalid && m_axi_awready) begin
        if (m_axi_awsize != 3'(BEAT_SHIFT) || m_axi_awburst != 2'b01)
          bus_fault($sformatf(
                    "write burst of size %0d type %0d, only full-beat INCR is served",
                    m_axi_awsize,
                    m_axi_awburst
                    ));
        burst.id   = m_axi_awid;
        burst.addr = m_axi_awaddr;
        burst.len  = int'(m_axi_awlen) + 1;
        burst.due  = 0;
        writes.push_back(burst);
        write_bursts++;
        aw_taken++;
      end

      // Note data bursts that start or close before their address
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_open == 0) begin
          w_started++;
          if (w_started > aw_taken) data_ahead_bursts++;
        end
        w_open++;
        if (m_axi_wlast) begin
          w_closed++;
          if (w_closed > aw_taken) data_first_bursts++;
          w_open = 0;
        end else if (w_open > 256) begin
          bus_fault("write data burst of more than 256 beats without wlast");
        end
      end

      beat.data = m_axi_wdata;
      beat.strb = m_axi_wstrb;
      beat.last = m_axi_wlast;
      if (!write_early) begin
        m_axi_awready <= (writes.size() < MAX_READS) && ($urandom_range(99) < aw_ready());
        if (m_axi_wvalid && m_axi_wready && writes.size() != 0) take_beat(beat);
        m_axi_wready <= (writes.size() != 0 || (m_axi_awvalid && m_axi_awready)) && ($urandom_range(
            99
        ) < write_ready());
      end else begin
        if (m_axi_wvalid && m_axi_wready) begin
          wbuf.push_back(beat);
          if (wbuf.size() > peak_write_buffer) peak_write_buffer = wbuf.size();
        end

        // Pair the data in order with the addresses, whichever came first
        while (writes.size() != 0 && wbuf.size() != 0) take_beat(wbuf.pop_front());
        m_axi_awready <= (writes.size() < MAX_READS) && ($urandom_range(99) < aw_ready());
        m_axi_wready  <= (wbuf.size() < write_buffer) && ($urandom_range(99) < write_ready());
      end

      // Write responses in completion order
      if (m_axi_bvalid && m_axi_bready) m_axi_bvalid <= 1'b0;
      if ((!m_axi_bvalid || m_axi_bready) && responses.size() != 0 && responses[0].due <= now) begin
        burst = responses.pop_front();
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= burst.id;
        m_axi_bresp <= response_at(burst.addr);
      end
    end
  end

endmodule
