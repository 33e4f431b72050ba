// Ningbo-GFB testbench classes
package ngb_tb_pkg;
  import ngb_pkg::*;
  import ngb_model_dpi_pkg::*;

  // Register offsets
  localparam bit [13:0] REG_ID = 14'h000;
  localparam bit [13:0] REG_CTRL = 14'h004;
  localparam bit [13:0] REG_STATUS = 14'h008;
  localparam bit [13:0] REG_IRQ_STATUS = 14'h00C;
  localparam bit [13:0] REG_IRQ_ENABLE = 14'h010;
  localparam bit [13:0] REG_KVALID = 14'h014;
  localparam bit [13:0] REG_ERR_CAUSE = 14'h018;
  localparam bit [13:0] REG_ERR_ADDR = 14'h01C;
  localparam bit [13:0] REG_WIDTH = 14'h020;
  localparam bit [13:0] REG_HEIGHT = 14'h024;
  localparam bit [13:0] REG_VAR_THRESHOLD = 14'h028;
  localparam bit [13:0] REG_COH_THRESHOLD = 14'h02C;
  localparam bit [13:0] REG_TARGET_DEV = 14'h030;
  localparam bit [13:0] REG_DEFAULT_FREQ = 14'h034;
  localparam bit [13:0] REG_OUT_SHIFT = 14'h038;
  localparam bit [13:0] REG_OUT_OFFSET = 14'h03C;
  localparam bit [13:0] REG_FILL_VALUE = 14'h040;
  localparam bit [13:0] REG_FRAME_BASE = 14'h044;
  localparam bit [13:0] REG_IMAGE_BASE = 14'h048;
  localparam bit [13:0] REG_MAP_BASE = 14'h04C;
  localparam bit [13:0] REG_KERNEL_BASE = 14'h050;
  localparam bit [13:0] REG_MODE = 14'h054;
  localparam bit [13:0] REG_CYCLES = 14'h080;
  localparam bit [13:0] REG_LOAD_WAITS = 14'h0A0;
  localparam bit [13:0] REG_ENABLES = 14'h0C0;
  localparam bit [13:0] REG_TREE_ENABLES = 14'h0E8;
  localparam bit [13:0] REG_NORM_ENABLES = 14'h0EC;
  localparam bit [13:0] WINDOW_BASE = 14'h2000;
  localparam bit [13:0] WINDOW_LAST = 14'h38FC;
  localparam bit [14:0] REG_ODD_BASE = 15'h058;
  localparam bit [14:0] REG_ODD_SHIFT = 15'h05C;
  localparam bit [14:0] REG_ODD_KERNEL_BASE = 15'h060;
  localparam bit [14:0] ODD_WINDOW_BASE = 15'h4000;
  localparam bit [14:0] ODD_WINDOW_LAST = 15'h58FC;
  localparam bit [14:0] REG_THIN_CTRL = 15'h064;
  localparam bit [14:0] REG_BIN_BASE = 15'h068;
  localparam bit [14:0] REG_SKEL_BASE = 15'h06C;
  localparam bit [14:0] REG_THIN_STATUS = 15'h070;
  localparam bit [14:0] REG_PASS4_CYCLES = 15'h0A4;
  localparam bit [14:0] REG_THIN_ENABLES = 15'h0F0;

  // Command and status bits
  localparam bit [31:0] CMD_START = 32'h1;
  localparam bit [31:0] CMD_ABORT = 32'h2;
  localparam bit [31:0] CMD_KLOAD = 32'h4;
  localparam bit [31:0] CMD_KLOAD_ODD = 32'h8;
  localparam bit [31:0] IRQ_DONE = 32'h1;
  localparam bit [31:0] IRQ_ERROR = 32'h2;
  localparam bit [31:0] IRQ_ABORTED = 32'h4;
  localparam bit [31:0] IRQ_KLOAD_DONE = 32'h8;
  localparam bit [31:0] STATUS_BUSY = 32'h1;
  localparam bit [31:0] STATUS_KLOAD_BUSY = 32'h2;
  localparam bit [31:0] STATUS_KVALID = 32'h4;
  localparam bit [31:0] STATUS_STOPPED = 32'h8;
  localparam bit [31:0] STATUS_KVALID_ODD = 32'h100;
  localparam bit [31:0] KVALID_EVEN = 32'h1;
  localparam bit [31:0] KVALID_ODD = 32'h2;
  localparam bit [31:0] MODE_BLEND = 32'h1;
  localparam bit [31:0] MODE_QUAD = 32'h2;
  localparam bit [31:0] MODE_THIN = 32'h4;
  localparam bit [31:0] THIN_STATUS_CONVERGED = 32'h100;
  localparam int ID_VALUE = 32'h4E47_4233;

  // Index of the pass 3 cycle counter among the eight from REG_CYCLES
  localparam int PASS3_COUNTER = 6;
  localparam int DRAIN_COUNTER = 7;

  // Error cause of a read burst protocol error, named here because the design package may lack it
  localparam bit [3:0] ERROR_CAUSE_PROTOCOL = 4'd8;

  localparam int KERNEL_BYTES = 6400;
  localparam int MAX_PIXELS = MAX_FRAME_WIDTH * MAX_FRAME_HEIGHT;
  // Bytes of the largest bit image, one bit per pixel
  localparam int MAX_BIT_BYTES = MAX_PIXELS / 8;

  // Points of a clock cycle, in ns after the falling edge. The clock loop alone runs at
  // DRIVE_TIME, where it drives the bus models, and at COUNT_TIME, where it counts the edge and
  // samples the handshakes. Tests change pins and bus model settings at the falling edge, read
  // outputs and the edge count at READ_TIME, and the APB master samples PREADY at PREADY_TIME.
  // No test process runs at the two points of the clock loop, so the order in which the
  // simulator resumes the processes of one time step cannot change a run.
  localparam int DRIVE_TIME = 1;
  localparam int COUNT_TIME = 2;
  localparam int READ_TIME = 3;
  localparam int PREADY_TIME = 4;

  // Job registers
  typedef struct {
    int unsigned width;
    int unsigned height;
    int unsigned variance_threshold;
    int unsigned coherence_threshold;
    int unsigned target_deviation;
    int unsigned default_frequency;
    int unsigned output_shift;
    int unsigned output_offset;
    int unsigned fill_value;
    bit [31:0]   frame_base;
    bit [31:0]   image_base;
    bit [31:0]   map_base;
    bit [31:0]   kernel_base;
    bit          blend;
    bit          quad;
    bit [31:0]   odd_base;
    int unsigned odd_shift;
    bit [31:0]   odd_kernel_base;
    bit          thin;
    int unsigned thin_threshold;
    bit          thin_polarity;
    int unsigned thin_max_iterations;
    bit [31:0]   bin_base;
    bit [31:0]   skel_base;
  } ngb_job_t;

  // Outcome of pass 4: iterations that removed a pixel, CONVERGED and passes over the store
  typedef struct {
    int unsigned iterations;
    bit          converged;
    int unsigned passes;
  } ngb_thin_status_t;

  // Cycle figures of a thin job. The binary and skeleton passes are measured from the beats of
  // their images, the binary pass from the start of pass 4 to its last beat.
  typedef struct {
    int unsigned job;
    int unsigned pass3;
    int unsigned clear_pass3;
    int unsigned pass4;
    int unsigned drain;
    int unsigned passes;
    int unsigned pass_bound;
    int unsigned bound;
    int unsigned binary_pass;
    int unsigned skeleton_pass;
  } ngb_thin_figures_t;

  // Bytes of one bit-image row, 8 * ceil(W / 64)
  function automatic int unsigned bit_row_bytes(int unsigned width);
    return 8 * ((width + 63) / 64);
  endfunction

  // Cycles of one pass over the thinning store with the write channel always ready
  function automatic int unsigned thin_pass_bound(int unsigned width, int unsigned height);
    return height * ((width + 63) / 64 + 1) + 32;
  endfunction

  // Cycles of pass 4, the W beats of pass 3 still queued added to the first pass
  function automatic int unsigned pass4_bound(int unsigned width, int unsigned height,
                                              int unsigned passes);
    return passes * thin_pass_bound(width, height) + width;
  endfunction

  // Read burst protocol faults of the read slave
  typedef enum int {
    READ_FAULT_NONE,
    READ_FAULT_EARLY_LAST,
    READ_FAULT_MISSING_LAST,
    READ_FAULT_STRAY_BEAT
  } read_fault_e;

  // Error response over an address range
  typedef struct {
    bit [31:0] low;
    bit [31:0] high;
    bit [1:0]  resp;
  } ngb_error_range_t;

  // Shared log, cycle count and random numbers
  class ngb_log;
    int unsigned cycle;
    int unsigned errors;
    int unsigned printed;
    string first_error;
    bit [31:0] state;

    function new(int unsigned seed);
      state = seed * 32'h9E37_79B9 + 32'h1234_5677;
      if (state == 0) state = 1;
      errors = 0;
      printed = 0;
      cycle = 0;
      first_error = "";
    endfunction

    function void fail(string message);
      if (errors == 0) first_error = message;
      errors++;
      if (printed < 30) begin
        printed++;
        $display("[%0d] ERROR %s", cycle, message);
      end
    endfunction

    function void note(string message);
      $display("[%0d] %s", cycle, message);
    endfunction

    // Xorshift random numbers, independent of the simulator seed
    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned bound);
      if (bound == 0) return 0;
      return next() % bound;
    endfunction

    function int unsigned between(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // Odd sum of a pixel rounded and shifted as the odd byte, before the clamp
  function automatic longint odd_rounded(longint sum, bit blend, int unsigned odd_shift);
    int unsigned shift = blend ? odd_shift + 10 : odd_shift;
    if (shift == 0) return sum;
    return (sum + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  // Check one burst address against the rules both AXI channels share
  function automatic void check_burst_rules(ngb_log log, string channel, bit [31:0] address,
                                            int unsigned length, logic [2:0] size,
                                            logic [1:0] burst, logic [3:0] id, logic [3:0] cache,
                                            logic [2:0] prot, int unsigned outstanding);
    bit [31:0] last = address + 8 * (length + 1) - 1;
    if (size != AXI_SIZE_8_BYTES)
      log.fail($sformatf("%s 0x%08h: %sSIZE %0d, expected 3", channel, address, channel, size));
    if (burst != AXI_BURST_INCR)
      log.fail($sformatf("%s 0x%08h: %sBURST %0d, expected INCR", channel, address, channel, burst
               ));
    if (id != 0)
      log.fail($sformatf("%s 0x%08h: %sID %0d, expected 0", channel, address, channel, id));
    if (cache != AXI_CACHE_MODIFIABLE || prot != 0)
      log.fail($sformatf(
               "%s 0x%08h: %sCACHE %0h %sPROT %0h", channel, address, channel, cache, channel, prot
               ));
    if (length > 15)
      log.fail($sformatf("%s 0x%08h: %sLEN %0d over 15", channel, address, channel, length));
    if (address[2:0] != 0) log.fail($sformatf("%s 0x%08h: not 8-byte aligned", channel, address));
    if (address[31:12] != last[31:12])
      log.fail($sformatf("%s 0x%08h len %0d crosses a 4 KB boundary", channel, address, length));
    if (outstanding >= 4)
      log.fail($sformatf("%s 0x%08h: a fifth burst outstanding", channel, address));
  endfunction

  // Error response over the one beat at an address
  function automatic ngb_error_range_t beat_error(bit [31:0] address, bit [1:0] resp);
    ngb_error_range_t range;
    range.low  = address;
    range.high = address + 7;
    range.resp = resp;
    return range;
  endfunction

  // Response to a burst: that of the first error range it touches, else OKAY
  function automatic bit [1:0] range_response(ngb_error_range_t ranges[$], bit [31:0] address,
                                              int unsigned length);
    bit [31:0] last = address + 8 * (length + 1) - 1;
    foreach (ranges[i]) begin
      if (address <= ranges[i].high && last >= ranges[i].low) return ranges[i].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  // Start a stall now and then, return the cycle the current stall ends
  function automatic int unsigned draw_stall(ngb_log log, int unsigned stall_until,
                                             int unsigned percent, int unsigned low,
                                             int unsigned high);
    if (log.cycle >= stall_until && log.chance(percent) && log.chance(10))
      return log.cycle + log.between(low, high);
    return stall_until;
  endfunction

  // Read a file of 64-bit hex words, one a line, skipping lines without one
  function automatic bit read_hex_words(ngb_log log, string path, output bit [63:0] words[$]);
    int file;
    string line;
    bit [63:0] word;
    words.delete();
    file = $fopen(path, "r");
    if (file == 0) begin
      log.fail($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(line, file) > 0) if ($sscanf(line, "%h", word) == 1) words.push_back(word);
    $fclose(file);
    return 1;
  endfunction

  // Sparse memory of 64-bit words
  class ngb_memory;
    bit [63:0] words[bit [28:0]];

    function void clear();
      words.delete();
    endfunction

    function bit [63:0] read_word(bit [31:0] address);
      bit [28:0] index = address[31:3];
      if (words.exists(index)) return words[index];
      return 64'h0;
    endfunction

    function void write_byte(bit [31:0] address, byte unsigned value);
      bit [28:0] index = address[31:3];
      bit [63:0] word = read_word(address);
      word[8*address[2:0]+:8] = value;
      words[index] = word;
    endfunction

    function byte unsigned read_byte(bit [31:0] address);
      bit [63:0] word = read_word(address);
      return word[8*address[2:0]+:8];
    endfunction
  endclass

  // APB4 master
  class ngb_apb_master;
    virtual ngb_tb_if vif;
    ngb_log log;
    int unsigned accesses;
    int unsigned wait_limit;

    function new(virtual ngb_tb_if vif, ngb_log log);
      this.vif   = vif;
      this.log   = log;
      accesses   = 0;
      wait_limit = 1000;
    endfunction

    function void idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // Run one access, setup phase in the next cycle
    task automatic access (input bit write, input bit [APB_ADDR_WIDTH-1:0] address,
                           input bit [31:0] wdata, input bit [3:0] strobe, output bit [31:0] rdata,
                           output bit error);
      int unsigned transfer_edge;
      access_at(write, address, wdata, strobe, 0, 1'b0, rdata, error, transfer_edge);
    endtask

    // Run one access whose transfer is at rising edge target, or with its setup phase in the
    // next cycle when target is 0. A placed access must take no wait state. With chain set the
    // bus is not idled after the transfer, so the next access may set up at once.
    task automatic access_at(input bit write, input bit [APB_ADDR_WIDTH-1:0] address,
                             input bit [31:0] wdata, input bit [3:0] strobe,
                             input int unsigned target, input bit chain, output bit [31:0] rdata,
                             output bit error, output int unsigned transfer_edge);
      int unsigned waits;
      @(negedge vif.clk);
      // Wait for the cycle before the transfer, once the clock loop has counted its edge
      if (target != 0) begin
        #READ_TIME;
        if (log.cycle + 1 > target)
          log.fail(
              $sformatf(
              "APB access to 0x%04h: edge %0d already passed (now %0d)", address, target, log.cycle
              ));
        while (log.cycle + 1 < target) begin
          @(negedge vif.clk);
          #READ_TIME;
        end
      end
      access_now(write, address, wdata, strobe, chain, rdata, error, transfer_edge, waits);
      if (target != 0 && waits != 0)
        log.fail($sformatf(
                 "APB access to 0x%04h took %0d wait states, expected none", address, waits));
    endtask

    // Run one access with its setup phase in the current cycle. Call it after a falling edge and
    // before the rising edge that follows. The transfer edge is the rising edge that takes
    // PREADY high.
    task automatic access_now(input bit write, input bit [APB_ADDR_WIDTH-1:0] address,
                              input bit [31:0] wdata, input bit [3:0] strobe, input bit chain,
                              output bit [31:0] rdata, output bit error,
                              output int unsigned transfer_edge, output int unsigned waits);
      // Set up
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = address;
      vif.pwdata = write ? wdata : $urandom;
      vif.pstrb = write ? strobe : 4'h0;
      vif.pprot = 3'b010;
      waits = 0;
      @(negedge vif.clk);
      vif.penable = 1'b1;

      // Sample after the clock loop has counted the edge, so the count names the transfer edge
      #PREADY_TIME;
      while (vif.pready !== 1'b1) begin
        waits++;
        if (waits > wait_limit) begin
          log.fail($sformatf("APB access to 0x%04h got no PREADY in %0d cycles", address, wait_limit
                   ));
          break;
        end
        @(negedge vif.clk);
        #PREADY_TIME;
      end
      transfer_edge = log.cycle;
      rdata = vif.prdata;
      error = vif.pslverr;
      accesses++;
      if (!chain) begin
        @(negedge vif.clk);
        idle();
      end
    endtask

    task automatic write(input bit [APB_ADDR_WIDTH-1:0] address, input bit [31:0] data,
                         output bit error, input bit [3:0] strobe = 4'hF);
      bit [31:0] unused;
      access (1'b1, address, data, strobe, unused, error);
    endtask

    task automatic read(input bit [APB_ADDR_WIDTH-1:0] address, output bit [31:0] data,
                        output bit error);
      access (1'b0, address, 32'h0, 4'h0, data, error);
    endtask
  endclass

  // AXI4 read slave over the shared memory
  class ngb_axi_read_slave;
    typedef struct {
      bit [31:0] address;
      int unsigned length;
      int unsigned beat;
      int unsigned ready_cycle;
      bit [1:0] resp;
      bit fault;
      int unsigned fault_beat;
    } burst_t;

    virtual ngb_tb_if vif;
    ngb_log log;
    ngb_memory memory;

    // Protocol fault, given to the first burst that reaches fault_address
    read_fault_e fault_mode;
    bit [31:0] fault_address;
    int unsigned fault_offset;
    bit fault_with_slverr;
    // Error response of a faulty beat with fault_with_slverr set, SLVERR unless changed after arming
    bit [1:0] fault_resp;
    bit fault_armed;
    int fault_cycle;
    bit [31:0] fault_burst_address;
    bit stray_pending;
    bit stray_valid;
    int unsigned stray_wait;
    // Place no stray beat before the edge after this one
    int unsigned stray_hold_until;

    // Backpressure knobs
    int unsigned ar_ready_percent;
    int unsigned r_gap_percent;
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned stall_percent;
    int unsigned stall_min;
    int unsigned stall_max;
    int unsigned ar_stall_until;
    int unsigned r_stall_until;
    // Draw no R gap for the beat of this edge (0 for none), so a released beat lands on it
    int unsigned r_sure_edge;
    ngb_error_range_t error_ranges[$];
    // Answer only the beats inside an error range with its error, not the whole burst
    bit error_per_beat;

    // Regions that may be read
    bit [31:0] frame_base;
    int unsigned frame_width;
    int unsigned frame_bytes;
    bit [31:0] kernel_base;
    bit kernel_enable;
    bit [31:0] odd_kernel_base;
    bit odd_kernel_enable;
    bit [31:0] frame_next;
    bit [31:0] kernel_next;
    bit [31:0] odd_kernel_next;
    bit frame_read[];
    bit kernel_read[KERNEL_BYTES];
    bit odd_kernel_read[KERNEL_BYTES];

    // State
    burst_t bursts[$];
    bit ar_waiting;
    bit [31:0] ar_address_held;
    bit [7:0] ar_length_held;
    bit r_valid;
    bit ar_valid_before;
    int unsigned ar_rise_cycle;
    int error_cycle;
    bit [31:0] first_error_address;
    int stop_cycle;
    int unsigned ar_count;
    int unsigned beat_count;
    int unsigned error_beats;
    int unsigned rready_low;
    int unsigned late_addresses;

    function new(virtual ngb_tb_if vif, ngb_log log, ngb_memory memory);
      this.vif = vif;
      this.log = log;
      this.memory = memory;
      ar_ready_percent = 100;
      r_gap_percent = 0;
      latency_min = 2;
      latency_max = 2;
      stall_percent = 0;
      stall_min = 50;
      stall_max = 300;
      error_per_beat = 1'b0;
      r_sure_edge = 0;
      frame_bytes = 0;
      kernel_enable = 1'b0;
      odd_kernel_enable = 1'b0;
      ar_count = 0;
      beat_count = 0;
      error_beats = 0;
      rready_low = 0;
      clear_fault();
      reset();
    endfunction

    // Arm one protocol fault. An early RLAST comes on beat offset, or on the last but one beat of
    // a shorter burst. A missing RLAST is on the last beat. A stray beat follows the burst once
    // no burst is outstanding.
    function void arm_fault(read_fault_e mode, bit [31:0] address, int unsigned offset,
                            bit with_slverr);
      fault_mode = mode;
      fault_address = address;
      fault_offset = offset;
      fault_with_slverr = with_slverr;
      fault_resp = AXI_RESP_SLVERR;
      fault_armed = mode != READ_FAULT_NONE;
      fault_cycle = -1;
      fault_burst_address = 0;
      stray_pending = 1'b0;
      stray_valid = 1'b0;
      stray_wait = 0;
      stray_hold_until = 0;
    endfunction

    function void clear_fault();
      arm_fault(READ_FAULT_NONE, 0, 0, 1'b0);
    endfunction

    // Record the beat that shows a protocol fault
    function void note_fault(bit [31:0] burst_address);
      fault_cycle = log.cycle;
      fault_burst_address = burst_address;
      if (error_cycle < 0) begin
        error_cycle = log.cycle;
        first_error_address = burst_address;
      end
    endfunction

    // A reset ends any job or load, so no region stays armed across it
    function void reset();
      disarm_frame();
      kernel_enable = 1'b0;
      odd_kernel_enable = 1'b0;
      bursts.delete();
      stray_pending = 1'b0;
      stray_valid = 1'b0;
      ar_stall_until = 0;
      r_stall_until = 0;
      ar_waiting = 1'b0;
      ar_valid_before = 1'b0;
      error_cycle = -1;
      stop_cycle = -1;
      r_valid = 1'b0;
      vif.arready = 1'b0;
      vif.rvalid = 1'b0;
      vif.rdata = '0;
      vif.rresp = '0;
      vif.rlast = 1'b0;
      vif.rid = '0;
    endfunction

    function void disarm_frame();
      frame_bytes = 0;
      frame_read.delete();
    endfunction

    // Drop a frame region that overlaps the kernel set at base. A job and a load never run
    // together, so such a region is left from an earlier job, and its check would take the
    // kernel reads.
    function void disarm_frame_over(bit [31:0] base);
      if (frame_bytes > 0 && base < frame_base + frame_bytes && frame_base < base + KERNEL_BYTES)
        disarm_frame();
    endfunction

    function void set_frame(bit [31:0] base, int unsigned width, int unsigned height);
      frame_base = base;
      frame_width = width;
      frame_bytes = width * height;
      frame_next = base;
      frame_read = new[frame_bytes];
      error_cycle = -1;
      stop_cycle = -1;
      late_addresses = 0;
    endfunction

    function void set_kernels(bit [31:0] base);
      disarm_frame_over(base);
      kernel_base   = base;
      kernel_enable = 1'b1;
      kernel_next   = base;
      foreach (kernel_read[i]) kernel_read[i] = 1'b0;
      error_cycle = -1;
      stop_cycle = -1;
      late_addresses = 0;
    endfunction

    function void set_odd_kernels(bit [31:0] base);
      disarm_frame_over(base);
      odd_kernel_base   = base;
      odd_kernel_enable = 1'b1;
      odd_kernel_next   = base;
      foreach (odd_kernel_read[i]) odd_kernel_read[i] = 1'b0;
      error_cycle = -1;
      stop_cycle = -1;
      late_addresses = 0;
    endfunction

    function int unsigned unread_odd_kernel_bytes();
      int unsigned count = 0;
      foreach (odd_kernel_read[i]) if (!odd_kernel_read[i]) count++;
      return count;
    endfunction

    function int unsigned unread_frame_bytes();
      int unsigned count = 0;
      foreach (frame_read[i]) if (!frame_read[i]) count++;
      return count;
    endfunction

    function int unsigned unread_kernel_bytes();
      int unsigned count = 0;
      foreach (kernel_read[i]) if (!kernel_read[i]) count++;
      return count;
    endfunction

    function bit [1:0] response_of(bit [31:0] address, int unsigned length);
      return range_response(error_ranges, address, length);
    endfunction

    // Drive the inputs for the next edge
    function void drive(bit in_reset);
      if (in_reset) begin
        reset();
        return;
      end
      ar_stall_until = draw_stall(log, ar_stall_until, stall_percent, stall_min, stall_max);
      r_stall_until = draw_stall(log, r_stall_until, stall_percent, stall_min, stall_max);
      vif.arready = log.cycle >= ar_stall_until && log.chance(ar_ready_percent);
      // Hold AR while a stray beat waits, so that no burst is outstanding when it arrives
      if (stray_pending) vif.arready = 1'b0;
      if (r_valid) return;
      if (stray_pending && bursts.size() == 0) begin
        stray_wait++;
        if (stray_wait == 5000)
          log.fail(
              "stray R beat not placed in 5000 cycles: RREADY stayed low with no burst outstanding");
        if (vif.rready === 1'b1 && log.cycle >= stray_hold_until) begin
          r_valid = 1'b1;
          stray_valid = 1'b1;
          vif.rvalid = 1'b1;
          vif.rdata = {$urandom, $urandom};
          vif.rresp = fault_with_slverr ? fault_resp : AXI_RESP_OKAY;
          vif.rlast = log.chance(50);
          return;
        end
      end
      if (bursts.size() > 0 && bursts[0].ready_cycle <= log.cycle &&
          log.cycle >= r_stall_until && (log.cycle + 1 == r_sure_edge || !log.chance(
              r_gap_percent
          ))) begin
        bit [31:0] address = bursts[0].address + 8 * bursts[0].beat;
        bit faulty = bursts[0].fault && bursts[0].beat == bursts[0].fault_beat;
        r_valid = 1'b1;
        vif.rvalid = 1'b1;
        vif.rdata = memory.read_word(address);
        vif.rresp = error_per_beat ? response_of(address, 0) : bursts[0].resp;
        vif.rlast = bursts[0].beat == bursts[0].length;
        if (faulty && fault_mode == READ_FAULT_EARLY_LAST) vif.rlast = 1'b1;
        if (faulty && fault_mode == READ_FAULT_MISSING_LAST) vif.rlast = 1'b0;
        if (faulty && fault_mode != READ_FAULT_STRAY_BEAT && fault_with_slverr)
          vif.rresp = fault_resp;
      end else begin
        vif.rvalid = 1'b0;
        vif.rdata  = {$urandom, $urandom};
        vif.rresp  = $urandom;
        vif.rlast  = $urandom;
      end
    endfunction

    // Check a burst inside a kernel set and mark its bytes read
    function void check_kernel_burst(bit [31:0] address, int unsigned length, string name,
                                     bit [31:0] base, ref bit [31:0] next,
                                     ref bit read[KERNEL_BYTES]);
      bit [31:0] last = address + 8 * (length + 1) - 1;
      if (last >= base + KERNEL_BYTES)
        log.fail($sformatf("AR 0x%08h len %0d runs past the %s", address, length, name));
      if (address < next)
        log.fail($sformatf("AR 0x%08h is not in ascending order (next 0x%08h)", address, next));
      next = last + 1;
      for (bit [31:0] a = address; a <= last && a < base + KERNEL_BYTES; a++) read[a-base] = 1'b1;
    endfunction

    // Check a burst address against the read rules
    function void check_address(bit [31:0] address, int unsigned length);
      bit [31:0] last = address + 8 * (length + 1) - 1;
      check_burst_rules(log, "AR", address, length, vif.arsize, vif.arburst, vif.arid, vif.arcache,
                        vif.arprot, bursts.size());
      if (frame_bytes > 0 && address >= frame_base && address < frame_base + frame_bytes) begin
        if (last >= frame_base + frame_bytes)
          log.fail($sformatf("AR 0x%08h len %0d runs past the frame", address, length));
        else if ((address - frame_base) / frame_width != (last - frame_base) / frame_width)
          log.fail($sformatf("AR 0x%08h len %0d crosses a row end", address, length));
        if (address < frame_next)
          log.fail($sformatf(
                   "AR 0x%08h is not in ascending order (next 0x%08h)", address, frame_next));
        frame_next = last + 1;
        for (bit [31:0] a = address; a <= last && a < frame_base + frame_bytes; a++)
        frame_read[a-frame_base] = 1'b1;
      end else if (kernel_enable && address >= kernel_base && address < kernel_base + KERNEL_BYTES)
      begin
        check_kernel_burst(address, length, "kernels", kernel_base, kernel_next, kernel_read);
      end else if (odd_kernel_enable && address >= odd_kernel_base &&
                   address < odd_kernel_base + KERNEL_BYTES) begin
        check_kernel_burst(address, length, "odd kernels", odd_kernel_base, odd_kernel_next,
                           odd_kernel_read);
      end else begin
        log.fail($sformatf("AR 0x%08h len %0d outside the frame and kernels", address, length));
      end
    endfunction

    // Record the handshakes of this edge
    function void sample ();
      if (vif.arvalid) begin
        if (!ar_valid_before) ar_rise_cycle = log.cycle;
        if (ar_waiting && (vif.araddr != ar_address_held || vif.arlen != ar_length_held))
          log.fail("AR changed while ARVALID waited for ARREADY");
        if (vif.arready) begin
          burst_t burst;
          check_address(vif.araddr, vif.arlen);
          // Report the first two late addresses of a job or load and count the rest
          if (error_cycle >= 0 && ar_rise_cycle > error_cycle + 1) begin
            if (late_addresses < 2)
              log.fail($sformatf(
                       "AR 0x%08h issued %0d cycles after the error",
                       vif.araddr,
                       ar_rise_cycle - error_cycle
                       ));
            late_addresses++;
          end
          if (stop_cycle >= 0 && ar_rise_cycle > stop_cycle) begin
            if (late_addresses < 2)
              log.fail($sformatf(
                       "AR 0x%08h issued %0d cycles after the abort",
                       vif.araddr,
                       ar_rise_cycle - stop_cycle
                       ));
            late_addresses++;
          end
          burst.address = vif.araddr;
          burst.length = vif.arlen;
          burst.beat = 0;
          burst.ready_cycle = log.cycle + log.between(latency_min, latency_max);
          burst.resp = response_of(vif.araddr, vif.arlen);
          burst.fault = 1'b0;
          burst.fault_beat = vif.arlen;
          // Give the armed fault to the first burst that reaches its address
          if (fault_armed && vif.araddr + 8 * vif.arlen + 7 >= fault_address &&
              (fault_mode != READ_FAULT_EARLY_LAST || vif.arlen > 0)) begin
            burst.fault = 1'b1;
            fault_armed = 1'b0;
            if (fault_mode == READ_FAULT_EARLY_LAST)
              burst.fault_beat = fault_offset < vif.arlen ? fault_offset : vif.arlen - 1;
          end
          bursts.push_back(burst);
          ar_count++;
          ar_waiting = 1'b0;
          ar_valid_before = 1'b0;
        end else begin
          ar_waiting = 1'b1;
          ar_valid_before = 1'b1;
          ar_address_held = vif.araddr;
          ar_length_held = vif.arlen;
        end
      end else begin
        if (ar_waiting) log.fail("ARVALID fell before ARREADY");
        ar_waiting = 1'b0;
        ar_valid_before = 1'b0;
      end
      // The read master is active while a burst is outstanding
      if (bursts.size() > 0 && vif.rready !== 1'b1 && rready_low++ < 5)
        log.fail($sformatf("RREADY low with %0d read bursts outstanding", bursts.size()));
      if (r_valid && vif.rready && stray_valid) begin
        // A beat with no burst outstanding
        r_valid = 1'b0;
        stray_valid = 1'b0;
        stray_pending = 1'b0;
        beat_count++;
        note_fault(0);
      end else if (r_valid && vif.rready) begin
        bit faulty = bursts[0].fault && bursts[0].beat == bursts[0].fault_beat;
        bit ends = bursts[0].beat == bursts[0].length;
        r_valid = 1'b0;
        beat_count++;
        if (vif.rresp != AXI_RESP_OKAY) begin
          if (error_cycle < 0) begin
            error_cycle = log.cycle;
            first_error_address = bursts[0].address;
          end
          error_beats++;
        end
        if (faulty && fault_mode == READ_FAULT_STRAY_BEAT) stray_pending = 1'b1;
        else if (faulty) note_fault(bursts[0].address);
        // An early RLAST ends the burst here
        if (faulty && fault_mode == READ_FAULT_EARLY_LAST) ends = 1'b1;
        if (ends) void'(bursts.pop_front());
        else bursts[0].beat++;
      end
    endfunction
  endclass

  // AXI4 write slave over the shared memory, with the write tracker
  class ngb_axi_write_slave;
    typedef struct {
      bit [31:0] address;
      int unsigned length;
      int unsigned beat;
      bit [1:0] resp;
      int unsigned rise_cycle;
    } burst_t;
    typedef struct {
      bit [63:0] data;
      bit [7:0] strobe;
      bit last;
    } beat_t;
    typedef struct {
      int unsigned ready_cycle;
      bit [1:0] resp;
      bit [31:0] address;
    } response_t;

    virtual ngb_tb_if vif;
    ngb_log log;
    ngb_memory memory;

    // Backpressure knobs
    int unsigned aw_ready_percent;
    int unsigned w_ready_percent;
    int unsigned stall_percent;
    int unsigned stall_min;
    int unsigned stall_max;
    int unsigned latency_min;
    int unsigned latency_max;
    ngb_error_range_t error_ranges[$];
    // Hold a failing response of one image until a burst of the other image is in flight, at
    // most this many edges past its ready cycle, 0 for no hold
    int unsigned error_hold_limit;
    int unsigned error_hold_edges;

    // Output regions and write counts
    bit [31:0] image_base;
    int unsigned image_width;
    int unsigned image_bytes;
    bit [31:0] map_base;
    int unsigned map_records;
    byte unsigned image_count[];
    byte unsigned map_count[];
    bit [31:0] odd_base;
    int unsigned odd_bytes;
    byte unsigned odd_count[];
    int unsigned outside_bytes;
    int unsigned double_bytes;
    // Bit images of a thin job, each contiguous from its base, and the edges of their first
    // and last beats
    bit [31:0] bin_base;
    bit [31:0] skel_base;
    int unsigned bit_bytes;
    int unsigned bit_row;
    byte unsigned bin_count[];
    byte unsigned skel_count[];
    int unsigned bin_beats;
    int unsigned skel_beats;
    int unsigned bin_first_edge;
    int unsigned bin_last_edge;
    int unsigned skel_first_edge;
    int unsigned skel_last_edge;

    // State
    burst_t bursts[$];
    beat_t early_beats[$];
    response_t responses[$];
    int unsigned outstanding;
    bit aw_waiting;
    bit [31:0] aw_address_held;
    bit [7:0] aw_length_held;
    bit aw_valid_before;
    int unsigned aw_rise_cycle;
    bit w_waiting;
    bit [63:0] w_data_held;
    bit [7:0] w_strobe_held;
    bit b_valid;
    int unsigned aw_stall_until;
    int unsigned w_stall_until;
    int unsigned b_stall_until;
    int error_cycle;
    int stop_cycle;
    int unsigned late_addresses;
    int unsigned aw_count;
    int unsigned beat_count;
    int unsigned error_responses;
    int unsigned bready_low;
    bit [31:0] first_error_address;

    // Pattern that repeats from job to job, counted from the edge of the last accepted START
    bit pattern_on;
    int unsigned pattern_seed;
    int unsigned pattern_origin;
    int unsigned b_ready_percent;
    int unsigned window_stall_percent;
    int unsigned w_held_edges;
    int unsigned beat_edges[$];
    // Edges counted from START on which AW and W stay shut, an empty range when first > last
    int unsigned shut_first;
    int unsigned shut_last;

    function new(virtual ngb_tb_if vif, ngb_log log, ngb_memory memory);
      this.vif = vif;
      this.log = log;
      this.memory = memory;
      aw_ready_percent = 100;
      w_ready_percent = 100;
      stall_percent = 0;
      stall_min = 50;
      stall_max = 300;
      latency_min = 1;
      latency_max = 1;
      image_bytes = 0;
      map_records = 0;
      aw_count = 0;
      beat_count = 0;
      bready_low = 0;
      pattern_on = 1'b0;
      pattern_seed = 0;
      pattern_origin = 0;
      b_ready_percent = 100;
      window_stall_percent = 0;
      w_held_edges = 0;
      shut_first = 1;
      shut_last = 0;
      error_hold_limit = 0;
      error_hold_edges = 0;
      reset();
    endfunction

    // Hold AW, W and B back by the pattern of a seed. Each channel is shut for whole windows of
    // 1,024 edges now and then, long enough to fill the write buffer of a blended pass 3, and
    // open on a share of the edges otherwise.
    function void hold_by_pattern(int unsigned seed);
      pattern_on = 1'b1;
      pattern_seed = seed * 32'h9E37_79B9 + 32'h7F4A_7C15;
      aw_ready_percent = 50;
      w_ready_percent = 30;
      b_ready_percent = 40;
      window_stall_percent = 40;
      stall_percent = 0;
      latency_min = 2;
      latency_max = 2;
      shut_first = 1;
      shut_last = 0;
    endfunction

    // Keep AW, W and B ready as with no backpressure, except that AW and W are shut on the
    // edges from first to last counted from START
    function void shut_between(int unsigned first, int unsigned last);
      pattern_on = 1'b1;
      aw_ready_percent = 100;
      w_ready_percent = 100;
      b_ready_percent = 100;
      window_stall_percent = 0;
      stall_percent = 0;
      latency_min = 1;
      latency_max = 1;
      shut_first = first;
      shut_last = last;
    endfunction

    // Mix the bits of a word, the finalizer of MurmurHash3
    function bit [31:0] mix(bit [31:0] value);
      value ^= value >> 16;
      value *= 32'h85EB_CA6B;
      value ^= value >> 13;
      value *= 32'hC2B2_AE35;
      value ^= value >> 16;
      return value;
    endfunction

    // Open or shut a channel on the next edge, counted from the START edge
    function bit pattern_open(int unsigned channel, int unsigned percent);
      int unsigned offset = log.cycle + 1 - pattern_origin;
      bit [31:0] window;
      bit [31:0] edge_bits;
      if (!pattern_on) return 1'b1;
      if (channel < 2 && offset >= shut_first && offset <= shut_last) return 1'b0;
      window = mix(pattern_seed ^ mix(32'(channel) << 24 ^ offset >> 10));
      if (window % 100 < window_stall_percent) return 1'b0;
      edge_bits = mix(pattern_seed + mix(32'(channel) << 28 ^ offset));
      return edge_bits % 100 < percent;
    endfunction

    function void reset();
      bursts.delete();
      early_beats.delete();
      responses.delete();
      outstanding = 0;
      aw_waiting = 1'b0;
      aw_valid_before = 1'b0;
      w_waiting = 1'b0;
      b_valid = 1'b0;
      aw_stall_until = 0;
      w_stall_until = 0;
      b_stall_until = 0;
      vif.awready = 1'b0;
      vif.wready = 1'b0;
      vif.bvalid = 1'b0;
      vif.bresp = '0;
      vif.bid = '0;
    endfunction

    // Start a job: new regions, counts cleared
    function void set_regions(bit [31:0] image, int unsigned width, int unsigned height,
                              bit [31:0] map, int unsigned records);
      image_base = image;
      image_width = width;
      image_bytes = width * height;
      map_base = map;
      map_records = records;
      image_count = new[image_bytes];
      map_count = new[4 * records];
      odd_bytes = 0;
      odd_count = new[0];
      bit_bytes = 0;
      bit_row = 0;
      bin_count = new[0];
      skel_count = new[0];
      bin_beats = 0;
      skel_beats = 0;
      outside_bytes = 0;
      double_bytes = 0;
      error_cycle = -1;
      stop_cycle = -1;
      late_addresses = 0;
      error_responses = 0;
      first_error_address = 0;
    endfunction

    // Add the odd image of a quad job, the layout of the image from its own base
    function void set_odd_region(bit [31:0] base);
      odd_base  = base;
      odd_bytes = image_bytes;
      odd_count = new[odd_bytes];
    endfunction

    // Add the binary image and the skeleton of a thin job
    function void set_bit_regions(bit [31:0] bin, bit [31:0] skel, int unsigned width,
                                  int unsigned height);
      bin_base = bin;
      skel_base = skel;
      bit_row = bit_row_bytes(width);
      bit_bytes = bit_row * height;
      bin_count = new[bit_bytes];
      skel_count = new[bit_bytes];
    endfunction

    function bit in_bin(bit [31:0] address);
      return bit_bytes > 0 && address >= bin_base && address < bin_base + bit_bytes;
    endfunction

    function bit in_skel(bit [31:0] address);
      return bit_bytes > 0 && address >= skel_base && address < skel_base + bit_bytes;
    endfunction

    function int unsigned map_span();
      return 8 * ((map_records + 1) / 2);
    endfunction

    function bit in_image(bit [31:0] address);
      return image_bytes > 0 && address >= image_base && address < image_base + image_bytes;
    endfunction

    function bit in_odd(bit [31:0] address);
      return odd_bytes > 0 && address >= odd_base && address < odd_base + odd_bytes;
    endfunction

    function bit other_image(bit [31:0] first, bit [31:0] second);
      return in_image(first) && in_odd(second) || in_odd(first) && in_image(second);
    endfunction

    // Hold a failing response at the head while no burst of the other image is in flight
    function bit hold_head();
      bit [31:0] address = responses[0].address;
      if (error_hold_limit == 0 || responses[0].resp == AXI_RESP_OKAY) return 1'b0;
      if (log.cycle >= responses[0].ready_cycle + error_hold_limit) return 1'b0;
      foreach (responses[i]) if (i > 0 && other_image(address, responses[i].address)) return 1'b0;
      foreach (bursts[i]) if (other_image(address, bursts[i].address)) return 1'b0;
      return 1'b1;
    endfunction

    function bit in_map(bit [31:0] address);
      return map_records > 0 && address >= map_base && address < map_base + map_span();
    endfunction

    function bit [1:0] response_of(bit [31:0] address, int unsigned length);
      return range_response(error_ranges, address, length);
    endfunction

    // Give a response already queued another value
    function void set_response(int unsigned index, bit [1:0] resp);
      if (index < responses.size()) responses[index].resp = resp;
      else log.fail($sformatf("write response %0d is not queued", index));
    endfunction

    // Count unwritten bytes of the image and the map
    function int unsigned unwritten_bytes();
      int unsigned count = 0;
      foreach (image_count[i]) if (image_count[i] == 0) count++;
      foreach (odd_count[i]) if (odd_count[i] == 0) count++;
      foreach (map_count[i]) if (map_count[i] == 0) count++;
      foreach (bin_count[i]) if (bin_count[i] == 0) count++;
      foreach (skel_count[i]) if (skel_count[i] == 0) count++;
      return count;
    endfunction

    function int unsigned written_bytes();
      int unsigned count = 0;
      foreach (image_count[i]) if (image_count[i] != 0) count++;
      foreach (odd_count[i]) if (odd_count[i] != 0) count++;
      foreach (map_count[i]) if (map_count[i] != 0) count++;
      foreach (bin_count[i]) if (bin_count[i] != 0) count++;
      foreach (skel_count[i]) if (skel_count[i] != 0) count++;
      return count;
    endfunction

    // Drive the inputs for the next edge
    function void drive(bit in_reset);
      bit b_open;
      if (in_reset) begin
        reset();
        return;
      end
      if (pattern_on) begin
        vif.awready = pattern_open(0, aw_ready_percent);
        vif.wready  = pattern_open(1, w_ready_percent);
      end else begin
        aw_stall_until = draw_stall(log, aw_stall_until, stall_percent, stall_min, stall_max);
        w_stall_until = draw_stall(log, w_stall_until, stall_percent, stall_min, stall_max);
        vif.awready = log.cycle >= aw_stall_until && log.chance(aw_ready_percent);
        vif.wready = log.cycle >= w_stall_until && log.chance(w_ready_percent);
      end
      if (b_valid) return;
      b_open = pattern_open(2, b_ready_percent);
      if (responses.size() > 0 && responses[0].ready_cycle <= log.cycle && hold_head()) begin
        error_hold_edges++;
        b_open = 1'b0;
      end
      if (responses.size() > 0 && responses[0].ready_cycle <= log.cycle &&
          log.cycle >= b_stall_until && b_open) begin
        b_valid = 1'b1;
        vif.bvalid = 1'b1;
        vif.bresp = responses[0].resp;
      end else begin
        vif.bvalid = 1'b0;
        vif.bresp  = $urandom;
      end
    endfunction

    // Check a burst inside one of the images, which share their width
    function void check_image_burst(bit [31:0] address, int unsigned length, string name,
                                    bit [31:0] base, int unsigned bytes);
      bit [31:0] last = address + 8 * (length + 1) - 1;
      if (last >= base + bytes)
        log.fail($sformatf("AW 0x%08h len %0d runs past the %s", address, length, name));
      else if ((address - base) / image_width != (last - base) / image_width)
        log.fail($sformatf("AW 0x%08h len %0d crosses an %s row end", address, length, name));
    endfunction

    // Check a burst address against the write rules
    function void check_address(bit [31:0] address, int unsigned length);
      bit [31:0] last = address + 8 * (length + 1) - 1;
      check_burst_rules(log, "AW", address, length, vif.awsize, vif.awburst, vif.awid, vif.awcache,
                        vif.awprot, outstanding);
      if (in_image(address)) begin
        check_image_burst(address, length, "image", image_base, image_bytes);
      end else if (in_odd(address)) begin
        check_image_burst(address, length, "odd image", odd_base, odd_bytes);
      end else if (in_map(address)) begin
        if (last >= map_base + map_span())
          log.fail($sformatf("AW 0x%08h len %0d runs past the map", address, length));
      end else if (in_bin(address)) begin
        if (last >= bin_base + bit_bytes)
          log.fail($sformatf("AW 0x%08h len %0d runs past the binary image", address, length));
      end else if (in_skel(address)) begin
        if (last >= skel_base + bit_bytes)
          log.fail($sformatf("AW 0x%08h len %0d runs past the skeleton", address, length));
      end else begin
        log.fail($sformatf("AW 0x%08h len %0d outside the images and map", address, length));
      end
    endfunction

    // Count a write of one image byte and report the first bytes written twice
    function void count_image_byte(bit [31:0] byte_address, string name, bit [31:0] base,
                                   ref byte unsigned count[]);
      int unsigned offset = byte_address - base;
      if (count[offset] != 0) begin
        double_bytes++;
        if (double_bytes <= 5)
          log.fail($sformatf(
                   "%s byte 0x%08h (row %0d, col %0d) written twice",
                   name,
                   byte_address,
                   offset / image_width,
                   offset % image_width
                   ));
      end
      count[offset]++;
    endfunction

    // Count a write of one bit-image byte and report the first bytes written twice
    function void count_bit_byte(bit [31:0] byte_address, string name, bit [31:0] base,
                                 ref byte unsigned count[]);
      int unsigned offset = byte_address - base;
      if (count[offset] != 0) begin
        double_bytes++;
        if (double_bytes <= 5)
          log.fail($sformatf(
                   "%s byte 0x%08h (row %0d, pixels %0d to %0d) written twice",
                   name,
                   byte_address,
                   offset / bit_row,
                   8 * (offset % bit_row),
                   8 * (offset % bit_row) + 7
                   ));
      end
      count[offset]++;
    endfunction

    // Note the edge of a bit-image beat
    function void note_bit_beat(bit [31:0] address);
      if (in_bin(address)) begin
        if (bin_beats == 0) bin_first_edge = log.cycle;
        bin_last_edge = log.cycle;
        bin_beats++;
      end else if (in_skel(address)) begin
        if (skel_beats == 0) skel_first_edge = log.cycle;
        skel_last_edge = log.cycle;
        skel_beats++;
      end
    endfunction

    // Apply one beat to its burst
    function void apply_beat(int index, beat_t beat);
      bit [31:0] address = bursts[index].address + 8 * bursts[index].beat;
      bit is_last = bursts[index].beat == bursts[index].length;
      bit [7:0] expected_strobe = 8'hFF;
      if (beat.last != is_last)
        log.fail($sformatf(
                 "W beat %0d of burst 0x%08h: WLAST %0d, expected %0d",
                 bursts[index].beat,
                 bursts[index].address,
                 beat.last,
                 is_last
                 ));
      if (in_map(address) && map_records % 2 == 1 && address == map_base + map_span() - 8)
        expected_strobe = 8'h0F;
      if (beat.strobe != expected_strobe)
        log.fail(
            $sformatf(
            "W beat at 0x%08h: WSTRB %02h, expected %02h", address, beat.strobe, expected_strobe));
      for (int i = 0; i < 8; i++) begin
        bit [31:0] byte_address = address + i;
        if (!beat.strobe[i]) continue;
        if (in_image(byte_address)) begin
          count_image_byte(byte_address, "image", image_base, image_count);
        end else if (in_odd(byte_address)) begin
          count_image_byte(byte_address, "odd image", odd_base, odd_count);
        end else if (in_bin(byte_address)) begin
          count_bit_byte(byte_address, "binary image", bin_base, bin_count);
        end else if (in_skel(byte_address)) begin
          count_bit_byte(byte_address, "skeleton", skel_base, skel_count);
        end else if (map_records > 0 && byte_address >= map_base &&
                     byte_address < map_base + 4 * map_records) begin
          int unsigned offset = byte_address - map_base;
          if (map_count[offset] != 0) begin
            double_bytes++;
            if (double_bytes <= 5)
              log.fail($sformatf(
                       "map byte 0x%08h (record %0d) written twice", byte_address, offset / 4));
          end
          map_count[offset]++;
        end else begin
          outside_bytes++;
          if (outside_bytes <= 5)
            log.fail($sformatf("byte 0x%08h written outside the images and map", byte_address));
        end
        // Store error bursts too, so their data is checked like any other
        memory.write_byte(byte_address, beat.data[8*i+:8]);
      end
      note_bit_beat(address);
      beat_count++;
      if (is_last) begin
        response_t response;
        response.ready_cycle = log.cycle + log.between(latency_min, latency_max);
        response.resp = bursts[index].resp;
        response.address = bursts[index].address;
        responses.push_back(response);
        bursts.delete(index);
      end else begin
        bursts[index].beat++;
      end
    endfunction

    // Record the handshakes of this edge
    function void sample ();
      beat_t beat;
      // Restart the pattern on an accepted START
      if (vif.psel && vif.penable && vif.pready && vif.pwrite && !vif.pslverr && vif.pstrb[0] &&
          vif.paddr == REG_CTRL && vif.pwdata[2:0] == CMD_START[2:0]) begin
        pattern_origin = log.cycle;
        beat_edges.delete();
      end

      // Write address
      if (vif.awvalid) begin
        if (!aw_valid_before) aw_rise_cycle = log.cycle;
        if (aw_waiting && (vif.awaddr != aw_address_held || vif.awlen != aw_length_held))
          log.fail("AW changed while AWVALID waited for AWREADY");
        if (vif.awready) begin
          burst_t burst;
          check_address(vif.awaddr, vif.awlen);
          if (error_cycle >= 0 && aw_rise_cycle > error_cycle + 1) begin
            late_addresses++;
            log.fail($sformatf(
                     "AW 0x%08h issued %0d cycles after the error response",
                     vif.awaddr,
                     aw_rise_cycle - error_cycle
                     ));
          end
          if (stop_cycle >= 0 && aw_rise_cycle > stop_cycle) begin
            late_addresses++;
            log.fail($sformatf(
                     "AW 0x%08h issued %0d cycles after the abort",
                     vif.awaddr,
                     aw_rise_cycle - stop_cycle
                     ));
          end
          burst.address = vif.awaddr;
          burst.length = vif.awlen;
          burst.beat = 0;
          burst.resp = response_of(vif.awaddr, vif.awlen);
          burst.rise_cycle = aw_rise_cycle;
          bursts.push_back(burst);
          outstanding++;
          aw_count++;
          aw_waiting = 1'b0;
          aw_valid_before = 1'b0;
          // Beats that came before their address
          while (early_beats.size() > 0) begin
            int index = -1;
            foreach (bursts[i]) if (index < 0 && bursts[i].beat <= bursts[i].length) index = i;
            if (index < 0) break;
            apply_beat(index, early_beats.pop_front());
            if (bursts.size() == 0) break;
          end
        end else begin
          aw_waiting = 1'b1;
          aw_address_held = vif.awaddr;
          aw_length_held = vif.awlen;
          aw_valid_before = 1'b1;
        end
      end else begin
        if (aw_waiting) log.fail("AWVALID fell before AWREADY");
        aw_waiting = 1'b0;
        aw_valid_before = 1'b0;
      end

      // Write data
      if (vif.wvalid) begin
        if (w_waiting && (vif.wdata != w_data_held || vif.wstrb != w_strobe_held))
          log.fail("W changed while WVALID waited for WREADY");
        if (!vif.wready) w_held_edges++;
        if (vif.wready) begin
          beat_edges.push_back(log.cycle - pattern_origin);
          beat.data   = vif.wdata;
          beat.strobe = vif.wstrb;
          beat.last   = vif.wlast;
          w_waiting   = 1'b0;
          if (bursts.size() > 0) apply_beat(0, beat);
          else early_beats.push_back(beat);
          if (early_beats.size() > 64) log.fail("more than 64 W beats ahead of their address");
        end else begin
          w_waiting = 1'b1;
          w_data_held = vif.wdata;
          w_strobe_held = vif.wstrb;
        end
      end else begin
        if (w_waiting) log.fail("WVALID fell before WREADY");
        w_waiting = 1'b0;
      end

      // Write response, BREADY high while the write master has a burst outstanding
      if (outstanding > 0 && vif.bready !== 1'b1 && bready_low++ < 5)
        log.fail($sformatf("BREADY low with %0d write bursts outstanding", outstanding));
      if (b_valid && vif.bready) begin
        b_valid = 1'b0;
        if (outstanding == 0) log.fail("B response with no burst outstanding");
        else outstanding--;
        if (responses[0].resp != AXI_RESP_OKAY) begin
          if (error_cycle < 0) begin
            error_cycle = log.cycle;
            first_error_address = responses[0].address;
          end
          error_responses++;
        end
        void'(responses.pop_front());
      end
    endfunction
  endclass

  // AXI4-Stream source
  class ngb_axis_source;
    typedef struct {
      bit [15:0] data;
      bit user;
      bit last;
    } beat_t;

    virtual ngb_tb_if vif;
    ngb_log log;
    beat_t beats[$];
    int unsigned gap_percent;
    int unsigned gap_until;
    bit t_valid;
    int unsigned taken;

    function new(virtual ngb_tb_if vif, ngb_log log);
      this.vif = vif;
      this.log = log;
      gap_percent = 0;
      taken = 0;
      reset();
    endfunction

    function void reset();
      t_valid = 1'b0;
      gap_until = 0;
      vif.tvalid = 1'b0;
      vif.tdata = '0;
      vif.tuser = 1'b0;
      vif.tlast = 1'b0;
    endfunction

    function void clear();
      beats.delete();
      reset();
    endfunction

    // Queue a frame, two pixels per beat
    function void push_frame(const ref byte unsigned frame[MAX_PIXELS], input int unsigned width,
                             input int unsigned height);
      for (int unsigned y = 0; y < height; y++) begin
        for (int unsigned b = 0; b < width / 2; b++) begin
          beat_t beat;
          beat.data = {frame[y*width+2*b+1], frame[y*width+2*b]};
          beat.user = y == 0 && b == 0;
          beat.last = b == width / 2 - 1;
          beats.push_back(beat);
        end
      end
    endfunction

    function void push_beat(bit [15:0] data, bit user, bit last);
      beat_t beat;
      beat.data = data;
      beat.user = user;
      beat.last = last;
      beats.push_back(beat);
    endfunction

    function void drive(bit in_reset);
      if (in_reset) begin
        reset();
        return;
      end
      if (t_valid) return;
      if (beats.size() > 0 && log.cycle >= gap_until && !log.chance(gap_percent)) begin
        t_valid = 1'b1;
        vif.tvalid = 1'b1;
        vif.tdata = beats[0].data;
        vif.tuser = beats[0].user;
        vif.tlast = beats[0].last;
      end else begin
        vif.tvalid = 1'b0;
        vif.tdata  = $urandom;
        vif.tuser  = $urandom;
        vif.tlast  = $urandom;
      end
    endfunction

    function void sample ();
      if (t_valid && vif.tready) begin
        t_valid = 1'b0;
        taken++;
        void'(beats.pop_front());
      end
    endfunction
  endclass

  // Test case: frame, size and name
  class ngb_case;
    string name;
    int unsigned width;
    int unsigned height;
    byte unsigned frame[MAX_PIXELS];

    // Read an integer field of the one-line JSON file
    static function int json_integer(string text, string key);
      string pattern = {"\"", key, "\":"};
      int value;
      for (int i = 0; i + pattern.len() <= text.len(); i++) begin
        if (text.substr(i, i + pattern.len() - 1) == pattern) begin
          if ($sscanf(text.substr(i + pattern.len(), text.len() - 1), "%d", value) == 1)
            return value;
        end
      end
      return -1;
    endfunction

    function bit load(string directory, string case_name, ngb_log log);
      int file;
      string line;
      string text = "";
      bit [63:0] words[$];
      name = case_name;
      file = $fopen({directory, "/", case_name, ".json"}, "r");
      if (file == 0) begin
        log.fail($sformatf("cannot open %s/%s.json", directory, case_name));
        return 0;
      end
      while ($fgets(line, file) > 0) text = {text, line};
      $fclose(file);
      width  = json_integer(text, "width");
      height = json_integer(text, "height");
      if (width < 16 || width > MAX_FRAME_WIDTH || height < 16 || height > MAX_FRAME_HEIGHT) begin
        log.fail($sformatf("%s.json: bad size %0d x %0d", case_name, width, height));
        return 0;
      end
      if (!read_hex_words(log, {directory, "/", case_name, ".frame.hex"}, words)) return 0;
      if (words.size() != width * height / 8) begin
        log.fail($sformatf(
                 "%s.frame.hex holds %0d words, expected %0d",
                 case_name,
                 words.size(),
                 width * height / 8
                 ));
        return 0;
      end
      foreach (words[w]) for (int i = 0; i < 8; i++) frame[8*w+i] = words[w][8*i+:8];
      return 1;
    endfunction
  endclass

  // Expected results from the C model, compared with memory
  class ngb_scoreboard;
    ngb_log log;
    ngb_memory memory;
    byte unsigned kernels[KERNEL_BYTES];
    byte unsigned odd_kernels[KERNEL_BYTES];
    int unsigned records[MAX_BLOCKS];
    byte unsigned image[MAX_PIXELS];
    byte unsigned odd_image[MAX_PIXELS];
    // Image and map of the same job with QUAD clear
    int unsigned plain_records[MAX_BLOCKS];
    byte unsigned plain_image[MAX_PIXELS];
    int unsigned width;
    int unsigned height;
    bit quad;
    // Thin job: both bit images and the status, and the image, odd image and map of the same
    // job with THIN clear
    bit thin;
    byte unsigned binary[MAX_BIT_BYTES];
    byte unsigned skeleton[MAX_BIT_BYTES];
    ngb_thin_status_t thin_status;
    int unsigned clear_records[MAX_BLOCKS];
    byte unsigned clear_image[MAX_PIXELS];
    byte unsigned clear_odd_image[MAX_PIXELS];

    function new(ngb_log log, ngb_memory memory);
      this.log = log;
      this.memory = memory;
    endfunction

    function bit read_kernel_file(string path, output byte unsigned bytes[KERNEL_BYTES]);
      bit [63:0] words[$];
      if (!read_hex_words(log, path, words)) return 0;
      if (words.size() != KERNEL_BYTES / 8) begin
        log.fail($sformatf("%s holds %0d words, expected %0d", path, words.size(), KERNEL_BYTES / 8
                 ));
        return 0;
      end
      foreach (words[w]) for (int i = 0; i < 8; i++) bytes[8*w+i] = words[w][8*i+:8];
      return 1;
    endfunction

    function bit load_kernels(string path);
      return read_kernel_file(path, kernels);
    endfunction

    function bit load_odd_kernels(string path);
      return read_kernel_file(path, odd_kernels);
    endfunction

    // Run the model on a frame with the job registers
    function bit predict(ngb_case frame_case, ngb_job_t job);
      width  = job.width;
      height = job.height;
      quad   = job.quad;
      thin   = job.thin;
      if (job.thin) return predict_thin(frame_case, job);
      if (job.quad) return predict_quad(frame_case, job);
      return predict_plain(frame_case, job, "", records, image);
    endfunction

    // Run the model with QUAD clear into a map and an image, suffix ending a failure message
    function bit predict_plain(ngb_case frame_case, ngb_job_t job, string suffix,
                               output int unsigned map[MAX_BLOCKS],
                               output byte unsigned pixels[MAX_PIXELS]);
      int status = ngb_dpi_run_job(
          job.width,
          job.height,
          job.variance_threshold,
          job.coherence_threshold,
          job.target_deviation,
          job.default_frequency,
          job.output_shift,
          job.output_offset,
          job.fill_value,
          frame_case.frame,
          kernels,
          map,
          pixels,
          job.blend,
          0,
          job.odd_shift,
          job.thin,
          job.thin_threshold,
          job.thin_polarity,
          job.thin_max_iterations
      );
      if (status != 0) begin
        log.fail({$sformatf("model returned %0d for %s", status, frame_case.name), suffix});
        return 0;
      end
      return 1;
    endfunction

    // Run the job with QUAD clear, then with QUAD set, so the model's last job is the quad one
    function bit predict_quad(ngb_case frame_case, ngb_job_t job);
      if (!predict_plain(frame_case, job, " with QUAD clear", plain_records, plain_image)) return 0;
      return run_quad_model(frame_case, job, " with QUAD set");
    endfunction

    // Run the model's quad job into the map, the image and the odd image, suffix ending a
    // failure message
    function bit run_quad_model(ngb_case frame_case, ngb_job_t job, string suffix);
      int status = ngb_dpi_run_quad_job(
          job.width,
          job.height,
          job.variance_threshold,
          job.coherence_threshold,
          job.target_deviation,
          job.default_frequency,
          job.output_shift,
          job.output_offset,
          job.fill_value,
          frame_case.frame,
          kernels,
          odd_kernels,
          records,
          image,
          odd_image,
          job.blend,
          job.odd_shift,
          job.thin,
          job.thin_threshold,
          job.thin_polarity,
          job.thin_max_iterations
      );
      if (status != 0) begin
        log.fail({$sformatf("model returned %0d for %s", status, frame_case.name), suffix});
        return 0;
      end
      return 1;
    endfunction

    // Run the job with THIN clear, then with THIN set, so the model's last job is the thin one
    function bit predict_thin(ngb_case frame_case, ngb_job_t job);
      ngb_job_t clear_job = job;
      clear_job.thin = 1'b0;
      if (job.quad) begin
        if (!predict_quad(frame_case, clear_job)) return 0;
        clear_records = records;
        clear_image = image;
        clear_odd_image = odd_image;
      end else if (!predict_plain(
              frame_case, clear_job, " with THIN clear", clear_records, clear_image
          )) begin
        return 0;
      end
      return model_thin_job(frame_case, job);
    endfunction

    // Run the model's whole job with THIN set, and take the bit images in the memory layout and
    // the status
    function bit model_thin_job(ngb_case frame_case, ngb_job_t job);
      int bytes;
      bit [31:0] value;
      if (job.quad) begin
        if (!run_quad_model(frame_case, job, " with THIN set")) return 0;
      end else if (!predict_plain(frame_case, job, " with THIN set", records, image)) begin
        return 0;
      end
      bytes = ngb_dpi_get_bit_images(binary, skeleton);
      if (bytes != bit_row_bytes(job.width) * job.height) begin
        log.fail($sformatf(
                 "model gave %0d bytes of each bit image for %s, expected %0d",
                 bytes,
                 frame_case.name,
                 bit_row_bytes(
                     job.width
                 ) * job.height
                 ));
        return 0;
      end
      value = ngb_dpi_get_thin_status();
      thin_status.iterations = value[3:0];
      thin_status.converged = value[8];
      thin_status.passes = ngb_dpi_get_thin_passes();
      return 1;
    endfunction

    // Ridge pixels of the predicted binary image and skeleton
    function void bit_counts(output int unsigned binary_pixels,
                             output int unsigned skeleton_pixels);
      binary_pixels   = 0;
      skeleton_pixels = 0;
      for (int unsigned i = 0; i < bit_row_bytes(width) * height; i++) begin
        binary_pixels += $countones(binary[i]);
        skeleton_pixels += $countones(skeleton[i]);
      end
    endfunction

    // Odd bytes of the last prediction that saturate at -128 and 127, from the model's sums
    function void odd_extremes(ngb_job_t job, output int unsigned low, output int unsigned high);
      low  = 0;
      high = 0;
      for (int unsigned i = 0; i < width * height; i++) begin
        longint rounded = odd_rounded(ngb_dpi_trace_odd_sum(i), job.blend, job.odd_shift);
        if (rounded < -128) low++;
        if (rounded > 127) high++;
      end
    endfunction

    function int unsigned foreground_blocks();
      int unsigned count = 0;
      for (int b = 0; b < (width / 16) * (height / 16); b++) if (records[b][7]) count++;
      return count;
    endfunction

    // Compare one image in memory with its prediction, only where written if partial, and give
    // the number of mismatches. The odd image is named and printed as signed bytes.
    function int unsigned compare_image(
        bit [31:0] base, const ref byte unsigned expected[MAX_PIXELS], input bit partial,
        const ref byte unsigned count[], input bit odd, input string what);
      int unsigned mismatches = 0;
      for (int unsigned i = 0; i < width * height; i++) begin
        byte unsigned seen;
        if (partial && count[i] == 0) continue;
        seen = memory.read_byte(base + i);
        if (seen != expected[i]) begin
          mismatches++;
          if (mismatches <= 8)
            log.fail($sformatf(
                     "%s: %s (row %0d, col %0d) at 0x%08h is %0d, expected %0d (block %0d)",
                     what,
                     odd ? "odd pixel" : "pixel",
                     i / width,
                     i % width,
                     base + i,
                     odd ? int'(byte'(seen)) : int'(seen),
                     odd ? int'(byte'(expected[i])) : int'(expected[i]),
                     (i / width / 16) * (width / 16) + (i % width) / 16
                     ));
        end
      end
      return mismatches;
    endfunction

    // Compare memory with the prediction, only where written if partial
    function int unsigned compare(ngb_job_t job, bit partial, ngb_axi_write_slave writes,
                                  string what);
      int unsigned blocks = (width / 16) * (height / 16);
      int unsigned mismatches = compare_image(
          job.image_base, image, partial, writes.image_count, 1'b0, what
      );
      for (int unsigned b = 0; b < blocks; b++) begin
        bit [31:0] seen;
        if (partial && writes.map_count[4*b] == 0) continue;
        for (int i = 0; i < 4; i++) seen[8*i+:8] = memory.read_byte(job.map_base + 4 * b + i);
        if (seen != records[b]) begin
          mismatches++;
          if (mismatches <= 16)
            log.fail($sformatf(
                     "%s: record %0d at 0x%08h is %08h, expected %08h (orientation %0d/%0d frequency %0d/%0d foreground %0d/%0d coherence %0d/%0d mean %0d/%0d gain %0d/%0d)",
                     what,
                     b,
                     job.map_base + 4 * b,
                     seen,
                     records[b],
                     seen[3:0],
                     records[b][3:0],
                     seen[6:4],
                     records[b][6:4],
                     seen[7],
                     records[b][7],
                     seen[15:8],
                     records[b][15:8],
                     seen[23:16],
                     records[b][23:16],
                     seen[31:24],
                     records[b][31:24]
                     ));
        end
      end
      if (quad) mismatches += compare_quad(job, partial, writes, what);
      if (thin) mismatches += compare_thin(job, partial, writes, what);
      if (mismatches > 0)
        log.fail($sformatf("%s: %0d mismatches in the images and map", what, mismatches));
      return mismatches;
    endfunction

    // Compare the odd image with the prediction, and the image and map with the QUAD-clear job
    function int unsigned compare_quad(ngb_job_t job, bit partial, ngb_axi_write_slave writes,
                                       string what);
      int unsigned plain_mismatches = 0;
      int unsigned blocks = (width / 16) * (height / 16);
      // A job whose odd region was not set is checked everywhere
      int unsigned odd_mismatches = compare_image(
          job.odd_base,
          odd_image,
          partial && writes.odd_count.size() == width * height,
          writes.odd_count,
          1'b1,
          what
      );
      for (int unsigned i = 0; i < width * height; i++) begin
        byte unsigned seen;
        if (partial && writes.image_count[i] == 0) continue;
        seen = memory.read_byte(job.image_base + i);
        if (seen != plain_image[i]) begin
          plain_mismatches++;
          if (plain_mismatches <= 4)
            log.fail($sformatf(
                     "%s: pixel (row %0d, col %0d) is %0d, the same job with QUAD clear gives %0d",
                     what,
                     i / width,
                     i % width,
                     seen,
                     plain_image[i]
                     ));
        end
      end
      for (int unsigned b = 0; b < blocks; b++) begin
        bit [31:0] seen;
        if (partial && writes.map_count[4*b] == 0) continue;
        for (int i = 0; i < 4; i++) seen[8*i+:8] = memory.read_byte(job.map_base + 4 * b + i);
        if (seen != plain_records[b]) begin
          plain_mismatches++;
          if (plain_mismatches <= 8)
            log.fail($sformatf(
                     "%s: record %0d is %08h, the same job with QUAD clear gives %08h",
                     what,
                     b,
                     seen,
                     plain_records[b]
                     ));
        end
      end
      if (odd_mismatches > 0)
        log.fail($sformatf("%s: %0d mismatches in the odd image", what, odd_mismatches));
      if (plain_mismatches > 0)
        log.fail(
            $sformatf(
            "%s: %0d bytes and records differ from the job with QUAD clear", what, plain_mismatches
            ));
      return odd_mismatches + plain_mismatches;
    endfunction

    // Compare one bit image in memory with its prediction, only where written if partial
    function int unsigned compare_bits(
        bit [31:0] base, const ref byte unsigned expected[MAX_BIT_BYTES], input bit partial,
        const ref byte unsigned count[], input string name, input string what);
      int unsigned row = bit_row_bytes(width);
      int unsigned mismatches = 0;
      for (int unsigned i = 0; i < row * height; i++) begin
        byte unsigned seen;
        if (partial && count[i] == 0) continue;
        seen = memory.read_byte(base + i);
        if (seen != expected[i]) begin
          mismatches++;
          if (mismatches <= 8)
            log.fail($sformatf(
                     "%s: %s byte at 0x%08h (row %0d, pixels %0d to %0d) is %02h, expected %02h",
                     what,
                     name,
                     base + i,
                     i / row,
                     8 * (i % row),
                     8 * (i % row) + 7,
                     seen,
                     expected[i]
                     ));
        end
      end
      return mismatches;
    endfunction

    // Compare both bit images with the prediction, and the image, odd image and map with the
    // job with THIN clear
    function int unsigned compare_thin(ngb_job_t job, bit partial, ngb_axi_write_slave writes,
                                       string what);
      int unsigned bytes = bit_row_bytes(width) * height;
      int unsigned blocks = (width / 16) * (height / 16);
      int unsigned bit_mismatches;
      int unsigned clear_mismatches = 0;
      // A job whose bit regions were not set is checked everywhere
      bit bit_partial = partial && writes.bin_count.size() == bytes;
      bit_mismatches =
          compare_bits(job.bin_base, binary, bit_partial, writes.bin_count, "binary image", what);
      bit_mismatches += compare_bits(
          job.skel_base, skeleton, bit_partial, writes.skel_count, "skeleton", what
      );
      for (int unsigned i = 0; i < width * height; i++) begin
        byte unsigned seen;
        if (!partial || writes.image_count[i] != 0) begin
          seen = memory.read_byte(job.image_base + i);
          if (seen != clear_image[i]) begin
            clear_mismatches++;
            if (clear_mismatches <= 4)
              log.fail($sformatf(
                       "%s: pixel (row %0d, col %0d) is %0d, the same job with THIN clear gives %0d",
                       what,
                       i / width,
                       i % width,
                       seen,
                       clear_image[i]
                       ));
          end
        end
        if (quad && (!partial || writes.odd_count.size() != width * height ||
                     writes.odd_count[i] != 0)) begin
          seen = memory.read_byte(job.odd_base + i);
          if (seen != clear_odd_image[i]) begin
            clear_mismatches++;
            if (clear_mismatches <= 4)
              log.fail($sformatf(
                       "%s: odd pixel (row %0d, col %0d) is %0d, the same job with THIN clear gives %0d",
                       what,
                       i / width,
                       i % width,
                       int'(byte'(seen)),
                       int'(byte'(clear_odd_image[i]))
                       ));
          end
        end
      end
      for (int unsigned b = 0; b < blocks; b++) begin
        bit [31:0] seen;
        if (partial && writes.map_count[4*b] == 0) continue;
        for (int i = 0; i < 4; i++) seen[8*i+:8] = memory.read_byte(job.map_base + 4 * b + i);
        if (seen != clear_records[b]) begin
          clear_mismatches++;
          if (clear_mismatches <= 8)
            log.fail($sformatf(
                     "%s: record %0d is %08h, the same job with THIN clear gives %08h",
                     what,
                     b,
                     seen,
                     clear_records[b]
                     ));
        end
      end
      if (bit_mismatches > 0)
        log.fail($sformatf("%s: %0d mismatches in the bit images", what, bit_mismatches));
      if (clear_mismatches > 0)
        log.fail(
            $sformatf(
            "%s: %0d bytes and records differ from the job with THIN clear", what, clear_mismatches
            ));
      return bit_mismatches + clear_mismatches;
    endfunction

    // Write the map and image in memory for the Python checks
    function void dump(ngb_job_t job, string directory);
      int file;
      int unsigned blocks = (width / 16) * (height / 16);
      file = $fopen({directory, "/map.hex"}, "w");
      if (file == 0) begin
        log.fail($sformatf("cannot write %s/map.hex", directory));
        return;
      end
      for (int unsigned b = 0; b < blocks; b++) begin
        bit [31:0] record;
        for (int i = 0; i < 4; i++) record[8*i+:8] = memory.read_byte(job.map_base + 4 * b + i);
        $fdisplay(file, "%08h", record);
      end
      $fclose(file);
      if (!dump_image(job.image_base, directory, "image.hex")) return;
      if (quad) void'(dump_image(job.odd_base, directory, "odd.hex"));
      if (thin) begin
        if (!dump_bits(job.bin_base, directory, "binary.hex")) return;
        void'(dump_bits(job.skel_base, directory, "skeleton.hex"));
      end
    endfunction

    // Write one bit image in memory as 64-bit words
    function bit dump_bits(bit [31:0] base, string directory, string name);
      int file = $fopen({directory, "/", name}, "w");
      if (file == 0) begin
        log.fail($sformatf("cannot write %s/%s", directory, name));
        return 0;
      end
      for (int unsigned w = 0; w < bit_row_bytes(width) * height / 8; w++) begin
        $fdisplay(file, "%016h", memory.read_word(base + 8 * w));
      end
      $fclose(file);
      return 1;
    endfunction

    // Write one image in memory as 64-bit words
    function bit dump_image(bit [31:0] base, string directory, string name);
      int file = $fopen({directory, "/", name}, "w");
      if (file == 0) begin
        log.fail($sformatf("cannot write %s/%s", directory, name));
        return 0;
      end
      for (int unsigned w = 0; w < width * height / 8; w++) begin
        $fdisplay(file, "%016h", memory.read_word(base + 8 * w));
      end
      $fclose(file);
      return 1;
    endfunction
  endclass

  // Environment: clock loop, bus models and job helpers
  class ngb_env;
    virtual ngb_tb_if vif;
    ngb_log log;
    ngb_memory memory;
    ngb_apb_master apb;
    ngb_axi_read_slave reader;
    ngb_axi_write_slave writer;
    ngb_axis_source stream;
    ngb_scoreboard board;
    string case_directory;
    int unsigned cycle_limit;
    bit reset_at_edge;
    bit reset_before;
    int unsigned reset_edges;
    int unsigned ar_valid_cycles;
    int unsigned aw_valid_cycles;
    int unsigned w_valid_cycles;
    int unsigned qactive_cycles;
    bit stopped;
    // Leave every input pin to the test, the bus models paused
    bit hold_pins;
    // MODE holds a value other than its reset value
    bit mode_written;
    // KVALID.ODD was set since the last reset
    bit odd_valid;

    function new(virtual ngb_tb_if vif, int unsigned seed, string case_directory);
      this.vif = vif;
      this.case_directory = case_directory;
      log = new(seed);
      memory = new();
      apb = new(vif, log);
      reader = new(vif, log, memory);
      writer = new(vif, log, memory);
      stream = new(vif, log);
      board = new(log, memory);
      cycle_limit = 1_000_000;
      reset_at_edge = 1'b1;
      reset_before = 1'b1;
      reset_edges = 0;
      stopped = 1'b0;
      hold_pins = 1'b0;
      mode_written = 1'b0;
      odd_valid = 1'b0;
      apb.idle();
      vif.rst_n = 1'b0;
      vif.qreqn = 1'b1;
    endfunction

    // Check the reset values of the handshake outputs
    function void check_reset_outputs();
      if (vif.pready || vif.tready || vif.rready || vif.bready || vif.arvalid || vif.awvalid ||
          vif.wvalid || vif.irq)
        log.fail($sformatf(
                 "handshake output high in reset: PREADY %0d TREADY %0d RREADY %0d BREADY %0d ARVALID %0d AWVALID %0d WVALID %0d IRQ %0d",
                 vif.pready,
                 vif.tready,
                 vif.rready,
                 vif.bready,
                 vif.arvalid,
                 vif.awvalid,
                 vif.wvalid,
                 vif.irq
                 ));
    endfunction

    // Drive every input pin to a random value, QREQn too when asked
    function void scramble_inputs(bit qreqn_random);
      bit [31:0] bits = log.next();
      vif.psel = bits[0];
      vif.penable = bits[1];
      vif.pwrite = bits[2];
      vif.pstrb = bits[6:3];
      vif.pprot = bits[9:7];
      vif.paddr = bits[31:18];
      vif.pwdata = log.next();
      bits = log.next();
      vif.awready = bits[0];
      vif.wready = bits[1];
      vif.bvalid = bits[2];
      vif.bresp = bits[4:3];
      vif.bid = bits[8:5];
      vif.arready = bits[9];
      vif.rvalid = bits[10];
      vif.rlast = bits[11];
      vif.rresp = bits[13:12];
      vif.rid = bits[17:14];
      vif.tvalid = bits[18];
      vif.tuser = bits[19];
      vif.tlast = bits[20];
      vif.tdata = 16'(log.next());
      vif.rdata = {log.next(), log.next()};
      if (qreqn_random) vif.qreqn = log.chance(50);
      else vif.qreqn = 1'b1;
    endfunction

    // Drive after the falling edge, sample what the next rising edge will see
    task automatic run_clock();
      forever begin
        @(negedge vif.clk);
        #DRIVE_TIME;
        if (!hold_pins) begin
          reader.drive(!vif.rst_n);
          writer.drive(!vif.rst_n);
          stream.drive(!vif.rst_n);
        end
        #(COUNT_TIME - DRIVE_TIME);
        log.cycle++;
        if (reset_before && reset_edges > 0 && !vif.rst_n) check_reset_outputs();
        if (!vif.rst_n) begin
          reset_edges++;
          reset_before = 1'b1;
        end else begin
          reset_before = 1'b0;
          reader.sample();
          writer.sample();
          stream.sample();
          if (vif.arvalid) ar_valid_cycles++;
          if (vif.awvalid) aw_valid_cycles++;
          if (vif.wvalid) w_valid_cycles++;
          if (vif.qactive) qactive_cycles++;
        end
        if (log.cycle > cycle_limit) begin
          log.fail($sformatf("watchdog: test exceeded its bound of %0d cycles", cycle_limit));
          finish();
        end
      end
    endtask

    // Report the result and end the simulation
    function void finish();
      string name;
      if (!$value$plusargs("TEST=%s", name)) name = "unnamed";
      if (log.errors == 0) begin
        $display("PASS %s (%0d cycles)", name, log.cycle);
        $display("1 passed, 0 failed");
        $finish;
      end else begin
        $display("FAIL %s: %s (%0d errors)", name, log.first_error, log.errors);
        $display("0 passed, 1 failed");
        $fatal(1, "test %s failed", name);
      end
    endfunction

    task automatic wait_cycles(int unsigned count);
      repeat (count) @(negedge vif.clk);
    endtask

    // Wait up to limit cycles for the answer to a Q-channel request, and return the edge that
    // lowered QACCEPTn or raised QDENY, 0 when none did
    task automatic q_answer(int unsigned limit, output bit accepted, output bit denied,
                            output int unsigned answer_edge);
      accepted = 1'b0;
      denied = 1'b0;
      answer_edge = 0;
      for (int i = 0; i < limit && !accepted && !denied; i++) begin
        @(negedge vif.clk);
        #READ_TIME;
        accepted = !vif.qacceptn;
        denied   = vif.qdeny;
        if (accepted || denied) answer_edge = log.cycle - 1;
      end
    endtask

    // Lower QREQn and wait for the answer
    task automatic q_request(output bit accepted, output bit denied, input string what);
      int unsigned answer_edge;
      @(negedge vif.clk);
      vif.qreqn = 1'b0;
      q_answer(40, accepted, denied, answer_edge);
      if (!accepted && !denied) log.fail($sformatf("%s: no Q-channel answer in 40 cycles", what));
    endtask

    // Raise QREQn and wait for the run state
    task automatic q_release(string what);
      @(negedge vif.clk);
      vif.qreqn = 1'b1;
      for (int i = 0; i < 40 && !(vif.qacceptn && !vif.qdeny); i++) begin
        @(negedge vif.clk);
        #READ_TIME;
      end
      if (!vif.qacceptn || vif.qdeny)
        log.fail($sformatf("%s: Q-channel did not return to run", what));
    endtask

    // Lower QREQn offset cycles from now and wait up to limit cycles for the answer
    task automatic q_request_after(int offset, int unsigned limit, output bit accepted,
                                   output bit denied, output int unsigned answer_edge);
      fork
        begin
          repeat (offset) @(negedge vif.clk);
          vif.qreqn = 1'b0;
        end
        q_answer(limit, accepted, denied, answer_edge);
      join
    endtask

    // Hold reset for a number of cycles, release at a falling edge
    task automatic reset(int unsigned cycles = 6);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      apb.idle();
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      stopped = 1'b0;
      mode_written = 1'b0;
      odd_valid = 1'b0;
    endtask

    // Register access helpers
    task automatic write(bit [APB_ADDR_WIDTH-1:0] address, bit [31:0] data,
                         bit [3:0] strobe = 4'hF);
      bit error;
      apb.write(address, data, error, strobe);
      if (error) log.fail($sformatf("APB write 0x%08h to 0x%04h got PSLVERR", data, address));
    endtask

    task automatic write_refused(bit [APB_ADDR_WIDTH-1:0] address, bit [31:0] data, string what);
      bit error;
      apb.write(address, data, error);
      if (!error)
        log.fail($sformatf("%s: write 0x%08h to 0x%04h was not refused", what, data, address));
    endtask

    task automatic read(bit [APB_ADDR_WIDTH-1:0] address, output bit [31:0] data);
      bit error;
      apb.read(address, data, error);
      if (error) log.fail($sformatf("APB read of 0x%04h got PSLVERR", address));
    endtask

    task automatic expect_read(bit [APB_ADDR_WIDTH-1:0] address, bit [31:0] expected, string what,
                               bit [31:0] mask = 32'hFFFF_FFFF);
      bit [31:0] data;
      read(address, data);
      if ((data & mask) != (expected & mask))
        log.fail($sformatf(
                 "%s: read 0x%08h from 0x%04h, expected 0x%08h (mask 0x%08h)",
                 what,
                 data,
                 address,
                 expected,
                 mask
                 ));
    endtask

    // Wait for the interrupt line with a bound
    task automatic wait_irq(int unsigned bound, string what);
      int unsigned start = log.cycle;
      while (vif.irq !== 1'b1) begin
        if (log.cycle - start > bound) begin
          log.fail($sformatf("%s: no interrupt within %0d cycles", what, bound));
          return;
        end
        @(negedge vif.clk);
        #READ_TIME;
      end
    endtask

    // Wait until STATUS.BUSY falls
    task automatic wait_idle(int unsigned bound, string what);
      bit [31:0] status;
      int unsigned start = log.cycle;
      forever begin
        read(REG_STATUS, status);
        if ((status & (STATUS_BUSY | STATUS_KLOAD_BUSY)) == 0) return;
        if (log.cycle - start > bound) begin
          log.fail($sformatf("%s: still busy after %0d cycles", what, bound));
          return;
        end
        wait_cycles(20);
      end
    endtask

    // Wait until STATUS.PHASE reaches a phase, 0 if the job passed it
    task automatic wait_phase(phase_e phase, int unsigned bound, output bit reached);
      bit [31:0] status;
      int unsigned start = log.cycle;
      reached = 1'b0;
      forever begin
        read(REG_STATUS, status);
        if (status[7:4] == phase) begin
          reached = 1'b1;
          return;
        end
        if (status[7:4] > phase || status[0] == 1'b0 || log.cycle - start > bound) return;
      end
    endtask

    // Read and clear the interrupt status, check it
    task automatic expect_irq_status(bit [31:0] expected, string what);
      bit [31:0] status;
      read(REG_IRQ_STATUS, status);
      if (status != expected)
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected 0x%0h", what, status, expected));
      write(REG_IRQ_STATUS, status);
    endtask

    task automatic expect_error(bit [3:0] cause, bit [31:0] address, string what);
      bit [31:0] value;
      read(REG_ERR_CAUSE, value);
      if (value[3:0] != cause)
        log.fail($sformatf("%s: ERR_CAUSE 0x%0h, expected cause %0d", what, value, cause));
      read(REG_ERR_ADDR, value);
      if (value != address)
        log.fail($sformatf("%s: ERR_ADDR 0x%08h, expected 0x%08h", what, value, address));
    endtask

    // Default job registers and addresses
    function ngb_job_t default_job(int unsigned width, int unsigned height);
      ngb_job_t job;
      job.width = width;
      job.height = height;
      job.variance_threshold = 100;
      job.coherence_threshold = 40;
      job.target_deviation = 40;
      job.default_frequency = 3;
      job.output_shift = 13;
      job.output_offset = 128;
      job.fill_value = 255;
      // Bases placed so bursts meet 4 KB boundaries inside rows
      job.frame_base = 32'h0001_07C8;
      job.image_base = 32'h0004_0338;
      job.map_base = 32'h0008_0FE8;
      job.kernel_base = 32'h0002_0F10;
      job.blend = 1'b0;
      job.quad = 1'b0;
      job.odd_base = 32'h000C_0F58;
      job.odd_shift = 13;
      job.odd_kernel_base = 32'h0003_1F08;
      job.thin = 1'b0;
      job.thin_threshold = 128;
      job.thin_polarity = 1'b0;
      job.thin_max_iterations = 15;
      job.bin_base = 32'h000E_0FC8;
      job.skel_base = 32'h000F_1FE0;
      return job;
    endfunction

    task automatic write_job(ngb_job_t job);
      write(REG_WIDTH, job.width);
      write(REG_HEIGHT, job.height);
      write(REG_VAR_THRESHOLD, job.variance_threshold);
      write(REG_COH_THRESHOLD, job.coherence_threshold);
      write(REG_TARGET_DEV, job.target_deviation);
      write(REG_DEFAULT_FREQ, job.default_frequency);
      write(REG_OUT_SHIFT, job.output_shift);
      write(REG_OUT_OFFSET, job.output_offset);
      write(REG_FILL_VALUE, job.fill_value);
      write(REG_FRAME_BASE, job.frame_base);
      write(REG_IMAGE_BASE, job.image_base);
      write(REG_MAP_BASE, job.map_base);
      write(REG_KERNEL_BASE, job.kernel_base);
      // Write MODE only once a blend, quad or thin job used it, so plain tests keep their cycle
      // timing
      if (job.blend || job.quad || job.thin || mode_written) begin
        write(REG_MODE, mode_value(job));
        mode_written = job.blend || job.quad || job.thin;
      end
      if (job.quad) begin
        write(REG_ODD_BASE, job.odd_base);
        write(REG_ODD_SHIFT, job.odd_shift);
      end
      if (job.thin) begin
        write(REG_THIN_CTRL, thin_control(job));
        write(REG_BIN_BASE, job.bin_base);
        write(REG_SKEL_BASE, job.skel_base);
      end
    endtask

    // MODE and THIN_CTRL of a job
    function bit [31:0] mode_value(ngb_job_t job);
      return (job.thin ? MODE_THIN : 0) | (job.quad ? MODE_QUAD : 0) | (job.blend ? MODE_BLEND : 0);
    endfunction

    function bit [31:0] thin_control(ngb_job_t job);
      return {12'h0, 4'(job.thin_max_iterations), 7'h0, job.thin_polarity, 8'(job.thin_threshold)};
    endfunction

    // Place a frame and the kernels in memory
    function void place_frame(ngb_case frame_case, ngb_job_t job);
      for (int unsigned i = 0; i < frame_case.width * frame_case.height; i++)
      memory.write_byte(job.frame_base + i, frame_case.frame[i]);
    endfunction

    function void place_kernels(const ref byte unsigned kernels[KERNEL_BYTES],
                                input bit [31:0] base);
      for (int i = 0; i < KERNEL_BYTES; i++) memory.write_byte(base + i, kernels[i]);
    endfunction

    // Load the kernels: KLOAD in the memory build, the window in the stream build
    task automatic load_kernels(ngb_job_t job, const ref byte unsigned kernels[KERNEL_BYTES]);
`ifdef NGB_STREAM
      write_window(kernels);
      write(REG_KVALID, odd_valid ? KVALID_EVEN | KVALID_ODD : KVALID_EVEN);
`else
      place_kernels(kernels, job.kernel_base);
      reader.set_kernels(job.kernel_base);
      write(REG_KERNEL_BASE, job.kernel_base);
      write(REG_IRQ_ENABLE, 32'hF);
      write(REG_CTRL, CMD_KLOAD);
      wait_irq(20000, "kernel load");
      expect_irq_status(IRQ_KLOAD_DONE, "kernel load");
      if (reader.unread_kernel_bytes() != 0)
        log.fail($sformatf("kernel load left %0d kernel bytes unread", reader.unread_kernel_bytes()
                 ));
`endif
      expect_read(REG_STATUS, STATUS_KVALID, "KVALID after the kernel load", STATUS_KVALID);
    endtask

    task automatic write_window(const ref byte unsigned kernels[KERNEL_BYTES]);
      for (int i = 0; i < KERNEL_BYTES / 4; i++) begin
        bit [31:0] data;
        for (int b = 0; b < 4; b++) data[8*b+:8] = kernels[4*i+b];
        write(WINDOW_BASE + 4 * i, data);
      end
    endtask

    // Load the odd kernels: KLOAD_ODD in the memory build, the odd window in the stream build
    task automatic load_odd_kernels(ngb_job_t job, const ref byte unsigned kernels[KERNEL_BYTES]);
      bit [31:0] valid;
      bit [31:0] even;
      read(REG_KVALID, even);
`ifdef NGB_STREAM
      write_odd_window(kernels);
      write(REG_KVALID, even | KVALID_ODD);
`else
      place_kernels(kernels, job.odd_kernel_base);
      reader.set_odd_kernels(job.odd_kernel_base);
      write(REG_ODD_KERNEL_BASE, job.odd_kernel_base);
      write(REG_IRQ_ENABLE, 32'hF);
      write(REG_CTRL, CMD_KLOAD_ODD);
      wait_irq(20000, "odd kernel load");
      expect_irq_status(IRQ_KLOAD_DONE, "odd kernel load");
      if (reader.unread_odd_kernel_bytes() != 0)
        log.fail($sformatf(
                 "odd kernel load left %0d kernel bytes unread", reader.unread_odd_kernel_bytes()));
`endif
      read(REG_KVALID, valid);
      if (valid != (even | KVALID_ODD))
        log.fail($sformatf(
                 "KVALID 0x%0h after the odd kernel load, expected 0x%0h", valid, even | KVALID_ODD
                 ));
      expect_read(REG_STATUS, STATUS_KVALID_ODD, "STATUS.KVALID_ODD after the odd kernel load",
                  STATUS_KVALID_ODD);
      odd_valid = 1'b1;
    endtask

    task automatic write_odd_window(const ref byte unsigned kernels[KERNEL_BYTES]);
      for (int i = 0; i < KERNEL_BYTES / 4; i++) begin
        bit [31:0] data;
        for (int b = 0; b < 4; b++) data[8*b+:8] = kernels[4*i+b];
        write(ODD_WINDOW_BASE + 4 * i, data);
      end
    endtask

    // Arm the bus models for a job on a frame
    function void arm_job(ngb_case frame_case, ngb_job_t job);
      writer.set_regions(job.image_base, job.width, job.height, job.map_base,
                         (job.width / 16) * (job.height / 16));
      if (job.quad) writer.set_odd_region(job.odd_base);
      if (job.thin) writer.set_bit_regions(job.bin_base, job.skel_base, job.width, job.height);
`ifdef NGB_STREAM
      stream.clear();
      stream.push_frame(frame_case.frame, frame_case.width, frame_case.height);
`else
      place_frame(frame_case, job);
      reader.set_frame(job.frame_base, job.width, job.height);
`endif
    endfunction

    // Cycle bound of one job with backpressure
    function int unsigned job_bound(ngb_job_t job);
      int unsigned thin_cycles = 0;
      // Allow four times the pass 4 bound at MAX_ITER 15 for backpressure
      if (job.thin) thin_cycles = 4 * pass4_bound(job.width, job.height, 31);
      return 40_000 + (job.quad ? 24 : 12) * job.width * job.height + thin_cycles;
    endfunction

    // Start a job and wait for its end
    task automatic run_job(ngb_job_t job, bit [31:0] expected_status, string what);
      write(REG_IRQ_ENABLE, 32'hF);
      write(REG_CTRL, CMD_START);
      wait_irq(job_bound(job), what);
      expect_irq_status(expected_status, what);
    endtask

    // Check a job that ended with DONE
    function void check_done(ngb_job_t job, string what);
      int unsigned unwritten = writer.unwritten_bytes();
      void'(board.compare(job, 1'b0, writer, what));
      if (unwritten != 0)
        log.fail($sformatf("%s: %0d bytes of the images and map unwritten", what, unwritten));
`ifndef NGB_STREAM
      if (reader.unread_frame_bytes() != 0)
        log.fail($sformatf("%s: %0d frame bytes never read", what, reader.unread_frame_bytes()));
`endif
      if (writer.outstanding != 0 || writer.bursts.size() != 0)
        log.fail($sformatf(
                 "%s: %0d write bursts still outstanding at DONE", what, writer.outstanding));
    endfunction

    // Check a job that ended early: written bytes are correct and written once
    function void check_partial(ngb_job_t job, string what);
      void'(board.compare(job, 1'b1, writer, what));
      if (writer.bursts.size() != 0 || writer.early_beats.size() != 0)
        log.fail($sformatf("%s: a write burst was left without its data", what));
      if (writer.outstanding != 0)
        log.fail(
            $sformatf(
            "%s: %0d write responses not collected when the job ended", what, writer.outstanding));
    endfunction

    // Load a case from the case directory, end the test if it is missing
    function ngb_case load_case(string name);
      ngb_case frame_case = new();
      if (!frame_case.load(case_directory, name, log)) finish();
      return frame_case;
    endfunction

    // Reset and load the kernels
    task automatic bring_up(ngb_job_t job);
      reset(8);
      load_kernels(job, board.kernels);
    endtask

    // Reset and load both kernel sets
    task automatic bring_up_quad(ngb_job_t job);
      bring_up(job);
      load_odd_kernels(job, board.odd_kernels);
    endtask

    // Predict a job on a case, arm the bus models and write the job registers
    task automatic prepare_job(ngb_case frame_case, ngb_job_t job);
      void'(board.predict(frame_case, job));
      arm_job(frame_case, job);
      write_job(job);
    endtask

    // Prepare a job and start it with every interrupt enabled, without waiting
    task automatic start_job(ngb_case frame_case, ngb_job_t job);
      prepare_job(frame_case, job);
      write(REG_IRQ_ENABLE, 32'hF);
      write(REG_CTRL, CMD_START);
    endtask

    // START a job that the configuration check refuses, expect the error at once
    task automatic start_with_config_error(string what);
      int unsigned start;
      write(REG_IRQ_ENABLE, 32'hF);
      start = log.cycle;
      write(REG_CTRL, CMD_START);
      wait_irq(20, what);
      if (log.cycle - start > 8)
        log.fail($sformatf("%s: interrupt %0d cycles after the START write", what, log.cycle - start
                 ));
      expect_irq_status(IRQ_ERROR, what);
    endtask

    // Full job on a case, bit exact
    task automatic job_on_case(ngb_case frame_case, ngb_job_t job, string what);
      log.note($sformatf("%s: %0d x %0d job on %s", what, job.width, job.height, frame_case.name));
      prepare_job(frame_case, job);
      run_job(job, IRQ_DONE, what);
      check_done(job, what);
      expect_read(REG_STATUS, 0, "STATUS after the job", STATUS_BUSY | STATUS_KLOAD_BUSY);
      log.note($sformatf(
               "%s: done, %0d foreground blocks of %0d",
               what,
               board.foreground_blocks(),
               (job.width / 16) * (job.height / 16)
               ));
    endtask

    //-------------------------------------------------------------------------
    // Thin jobs
    //-------------------------------------------------------------------------
    // Check THIN_STATUS against the model's status of the last thin prediction
    task automatic check_thin_status(string what);
      bit [31:0] expected = board.thin_status.iterations;
      if (board.thin_status.converged) expected |= THIN_STATUS_CONVERGED;
      expect_read(REG_THIN_STATUS, expected, {what, ": THIN_STATUS"});
    endtask

    // Read the cycle counters of a finished thin job. With the write channel always ready (ready
    // set) check pass 4 against the bound of the model's passes, and hold the first pass,
    // measured to the last beat of the binary image, and the read-out pass, measured over the
    // beats of the skeleton, to the bound of one pass, the first plus W.
    task automatic check_pass4(ngb_job_t job, bit ready, string what,
                               output ngb_thin_figures_t figures);
      bit [31:0] value;
      int unsigned pass4_start;
      read(REG_CYCLES, value);
      figures.job = value;
      read(REG_CYCLES + 4 * PASS3_COUNTER, value);
      figures.pass3 = value;
      read(REG_CYCLES + 4 * DRAIN_COUNTER, value);
      figures.drain = value;
      read(REG_PASS4_CYCLES, value);
      figures.pass4 = value;
      figures.passes = board.thin_status.passes;
      figures.pass_bound = thin_pass_bound(job.width, job.height);
      figures.bound = pass4_bound(job.width, job.height, figures.passes);
      // Place pass 4 from the START edge and the counters, which follow each other
      pass4_start = writer.pattern_origin + figures.job - figures.drain - figures.pass4;
      figures.binary_pass = writer.bin_beats == 0 ? 0 : writer.bin_last_edge - pass4_start;
      figures.skeleton_pass = writer.skel_beats == 0 ? 0 :
          writer.skel_last_edge - writer.skel_first_edge + 1;
      log.note($sformatf(
               "%s: pass 4 %0d cycles in %0d passes, bound %0d (%0d a pass plus W %0d); binary pass %0d, read-out pass %0d; pass 3 %0d, job %0d",
               what,
               figures.pass4,
               figures.passes,
               figures.bound,
               figures.pass_bound,
               job.width,
               figures.binary_pass,
               figures.skeleton_pass,
               figures.pass3,
               figures.job
               ));
      if (figures.pass4 == 0) log.fail($sformatf("%s: the pass 4 counter is 0", what));
      if (!ready) return;
      if (figures.pass4 > figures.bound)
        log.fail($sformatf(
                 "%s: pass 4 took %0d cycles in %0d passes, over its bound of %0d",
                 what,
                 figures.pass4,
                 figures.passes,
                 figures.bound
                 ));
      if (writer.bin_beats == 0 || writer.skel_beats == 0)
        log.fail($sformatf("%s: no beat of the binary image or the skeleton seen", what));
      if (figures.binary_pass > figures.pass_bound + job.width)
        log.fail($sformatf(
                 "%s: the last binary image beat came %0d cycles into pass 4, over the first pass's bound of %0d",
                 what,
                 figures.binary_pass,
                 figures.pass_bound + job.width
                 ));
      if (figures.skeleton_pass > figures.pass_bound)
        log.fail($sformatf(
                 "%s: the skeleton beats span %0d cycles, over the bound of one pass, %0d",
                 what,
                 figures.skeleton_pass,
                 figures.pass_bound
                 ));
    endtask

    // Run a job with THIN clear, then with THIN set, each bit exact against the model. Check that
    // the THIN-clear job keeps THIN_STATUS and leaves the pass 4 and thinning enable counters at
    // 0, and that the thin job's THIN_STATUS and pass 4 match the model, and, with same_cycles
    // set, that its pass 3 took the cycles of the THIN-clear job.
    task automatic thin_job_on_case(ngb_case frame_case, ngb_job_t job, bit same_cycles, bit ready,
                                    string what, output ngb_thin_figures_t figures);
      ngb_job_t clear_job = job;
      bit [31:0] status_before;
      bit [31:0] clear_pass3;
      clear_job.thin = 1'b0;
      read(REG_THIN_STATUS, status_before);
      job_on_case(frame_case, clear_job, {what, ", THIN clear"});
      read(REG_CYCLES + 4 * PASS3_COUNTER, clear_pass3);
      expect_read(REG_THIN_STATUS, status_before, {what, ", THIN clear: THIN_STATUS kept"});
      expect_read(REG_PASS4_CYCLES, 0, {what, ", THIN clear: pass 4 counter"});
      expect_read(REG_THIN_ENABLES, 0, {what, ", THIN clear: thinning enable counter"});
      job_on_case(frame_case, job, what);
      expect_read(REG_MODE, mode_value(job), {what, ": MODE after the job"});
      check_thin_status(what);
      check_pass4(job, ready, what, figures);
      figures.clear_pass3 = clear_pass3;
      if (same_cycles && figures.pass3 != clear_pass3)
        log.fail($sformatf(
                 "%s: pass 3 took %0d cycles, the same job with THIN clear %0d",
                 what,
                 figures.pass3,
                 clear_pass3
                 ));
    endtask

    // Set random backpressure on every channel
    function void backpressure(int unsigned level);
      writer.pattern_on = 1'b0;
      case (level)
        0: begin
          reader.ar_ready_percent = 100;
          reader.r_gap_percent = 0;
          reader.latency_min = 1;
          reader.latency_max = 1;
          reader.stall_percent = 0;
          writer.aw_ready_percent = 100;
          writer.w_ready_percent = 100;
          writer.stall_percent = 0;
          writer.latency_min = 1;
          writer.latency_max = 1;
          stream.gap_percent = 0;
        end
        1: begin
          reader.ar_ready_percent = 60;
          reader.r_gap_percent = 20;
          reader.latency_min = 2;
          reader.latency_max = 20;
          reader.stall_percent = 0;
          writer.aw_ready_percent = 50;
          writer.w_ready_percent = 70;
          writer.stall_percent = 0;
          writer.latency_min = 1;
          writer.latency_max = 12;
          stream.gap_percent = 20;
        end
        default: begin
          reader.ar_ready_percent = 40;
          reader.r_gap_percent = 35;
          reader.latency_min = 2;
          reader.latency_max = 40;
          reader.stall_percent = 3;
          writer.aw_ready_percent = 40;
          writer.w_ready_percent = 60;
          writer.stall_percent = 5;
          writer.latency_min = 1;
          writer.latency_max = 30;
          stream.gap_percent = 35;
        end
      endcase
    endfunction
  endclass

endpackage
