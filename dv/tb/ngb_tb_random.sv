// Ningbo-GFB random top-level tests
package ngb_tb_random_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;

  // Faults of random_errors
  typedef enum int {
    FAULT_READ_SLVERR,
    FAULT_READ_DECERR,
    FAULT_WRITE_SLVERR,
    FAULT_WRITE_DECERR,
    FAULT_ABORT,
    FAULT_KERNEL_READ,
    FAULT_KERNEL_ABORT,
    FAULT_CONFIG,
    FAULT_RESET
  } fault_e;

  // Channels that a long stall can hold
  typedef enum int {
    STALL_AR,
    STALL_R,
    STALL_AW,
    STALL_W,
    STALL_B,
    STALL_STREAM
  } stall_e;

  class ngb_random_tests;
    virtual ngb_tb_if vif;
    ngb_env env;
    ngb_log log;
    ngb_case sources[$];
    ngb_case frame_case;
    bit [31:0] kernel_base;
    string frame_text;
    string pressure_text;
    int unsigned slots_used[$];
    int unsigned job_start;
    int unsigned junk_left;
    int unsigned junk_before;
    int unsigned junk_after;
    // Registers of the next job, written while the current one runs
    bit queue_registers;
    bit queued_written;
    bit polling;
    // ABORT this many cycles after the first error response, or never if negative
    int abort_after_error = -1;
    ngb_job_t queued_registers;

    function new(virtual ngb_tb_if vif, ngb_env env);
      this.vif = vif;
      this.env = env;
      this.log = env.log;
      frame_case = new();
      kernel_base = 32'h0002_0F10;
    endfunction

    //-------------------------------------------------------------------------
    // Frames
    //-------------------------------------------------------------------------
    // Load the prints that frames are cropped from
    function void load_sources(string names[$]);
      foreach (names[i]) sources.push_back(env.load_case(names[i]));
    endfunction

    // Load the prints that the error and pass-3 stall tests crop from
    function void load_crop_prints();
      string names[$] = '{
          "loop_256x400",
          "whorl_256x400",
          "partial_256x400",
          "mixed_256x400",
          "noisy_160x240"
      };
      load_sources(names);
    endfunction

    // Mix the tests' kernels with negated, random, extreme and tiny ones, and put junk in the
    // bits of each word that hold no coefficient
    function void mix_kernels();
      int unsigned kinds[5] = '{0, 0, 0, 0, 0};
      for (int q = 0; q < KERNEL_COUNT; q++) begin
        int unsigned kind = log.below(5);
        kinds[kind]++;
        mix_kernel(q, kind);
      end
      log.note($sformatf(
               "kernel set: %0d kept, %0d negated, %0d random, %0d extreme, %0d tiny, junk in unused bits",
               kinds[0],
               kinds[1],
               kinds[2],
               kinds[3],
               kinds[4]
               ));
    endfunction

    // Rewrite kernel q of the board's bank as kind 0 kept, 1 negated, 2 random, 3 extreme or
    // 4 tiny, with junk in the bits of each word that hold no coefficient
    function void mix_kernel(int q, int unsigned kind);
      for (int w = 0; w < KERNEL_WORDS; w++) begin
        bit [127:0] bits;
        int count = w == KERNEL_WORDS - 1 ? COEF_COUNT - 12 * (KERNEL_WORDS - 1) : 12;
        for (int i = 0; i < 16; i++) bits[8*i+:8] = env.board.kernels[16*(10*q+w)+i];
        for (int c = 0; c < count; c++) begin
          logic signed [9:0] value = bits[10*c+:10];
          case (kind)
            1: value = value == -10'sd512 ? 10'sd511 : -value;
            2: value = 10'(log.below(1024));
            3: value = log.chance(50) ? 10'sd511 : -10'sd512;
            4: value = 10'(log.below(7) - 3);
            default: ;
          endcase
          bits[10*c+:10] = value;
        end
        for (int b = 10 * count; b < 128; b++) bits[b] = log.chance(50);
        for (int i = 0; i < 16; i++) env.board.kernels[16*(10*q+w)+i] = bits[8*i+:8];
      end
    endfunction

    static function byte unsigned clamp_pixel(real value);
      if (value <= 0.0) return 0;
      if (value >= 255.0) return 255;
      return byte'($rtoi(value + 0.5));
    endfunction

    // Paint one rectangle of the frame with one kind of content
    function string paint(int unsigned width, int unsigned x0, int unsigned y0, int unsigned w,
                          int unsigned h, int unsigned kind);
      case (kind)
        0: begin
          ngb_case source = sources[log.below(sources.size())];
          int unsigned sx = source.width > w ? log.below(source.width - w + 1) : 0;
          int unsigned sy = source.height > h ? log.below(source.height - h + 1) : 0;
          for (int unsigned y = 0; y < h; y++)
          for (int unsigned x = 0; x < w; x++)
          frame_case.frame[(y0+y)*width+x0+x] = source.frame[((sy + y) % source.height) *
              source.width + (sx + x) % source.width];
          return $sformatf("crop of %s at (%0d,%0d)", source.name, sx, sy);
        end
        1: begin
          byte unsigned level = log.below(256);
          for (int unsigned y = 0; y < h; y++)
          for (int unsigned x = 0; x < w; x++) frame_case.frame[(y0+y)*width+x0+x] = level;
          return $sformatf("flat %0d", level);
        end
        2: begin
          int center = log.between(20, 235);
          int amplitude = log.between(2, 120);
          for (int unsigned y = 0; y < h; y++)
          for (int unsigned x = 0; x < w; x++)
          frame_case.frame[(y0+y)*width+x0+x] =
              clamp_pixel(real'(center + int'(log.below(2 * amplitude + 1)) - amplitude));
          return $sformatf("noise %0d+-%0d", center, amplitude);
        end
        3, 5: begin
          // Stripes, kind 5 with an amplitude that saturates
          real angle = real'(log.below(3600)) / 10.0;
          real period = 4.0 + real'(log.below(150)) / 10.0;
          real phase = real'(log.below(628)) / 100.0;
          real radians = angle * 3.14159265358979 / 180.0;
          real along_x = $sin(radians);
          real along_y = -$cos(radians);
          int  mean = log.between(30, 225);
          int  amplitude = kind == 5 ? log.between(150, 400) : log.between(8, 127);
          int  noise = log.chance(50) ? log.between(0, 25) : 0;
          for (int unsigned y = 0; y < h; y++) begin
            for (int unsigned x = 0; x < w; x++) begin
              real value = real'(mean) + real'(amplitude) * $cos(
                  2.0 * 3.14159265358979 * (real'(x0 + x) * along_x + real'(y0 + y) * along_y) /
                      period + phase
              );
              if (noise > 0) value += real'(int'(log.below(2 * noise + 1)) - noise);
              frame_case.frame[(y0+y)*width+x0+x] = clamp_pixel(value);
            end
          end
          return $sformatf(
              "%s %0.1f deg period %0.1f mean %0d amplitude %0d noise %0d",
              kind == 5 ? string'("saturated stripes") : string'("stripes"),
              angle,
              period,
              mean,
              amplitude,
              noise
          );
        end
        default: begin
          byte unsigned level = log.chance(50) ? 8'd255 : 8'd0;
          for (int unsigned y = 0; y < h; y++)
          for (int unsigned x = 0; x < w; x++) frame_case.frame[(y0+y)*width+x0+x] = level;
          return level == 0 ? "dark 0" : "bright 255";
        end
      endcase
    endfunction

    // Build a frame from a base and random patches
    function void build_frame(int unsigned width, int unsigned height, string name);
      int unsigned patches = log.below(7);
      int unsigned base_kind;
      int unsigned roll = log.below(100);
      frame_case.name   = name;
      frame_case.width  = width;
      frame_case.height = height;
      // Pick the base
      if (roll < 55) base_kind = 0;
      else if (roll < 70) base_kind = 3;
      else if (roll < 80) base_kind = 2;
      else if (roll < 90) base_kind = 1;
      else base_kind = 5;
      frame_text = {"base ", paint(width, 0, 0, width, height, base_kind)};
      // Lay the patches over it, half on block edges
      for (int unsigned i = 0; i < patches; i++) begin
        int unsigned x0;
        int unsigned y0;
        int unsigned w;
        int unsigned h;
        int unsigned kind = log.below(6);
        if (log.chance(50)) begin
          x0 = 16 * log.below(width / 16);
          y0 = 16 * log.below(height / 16);
          w  = 16 * log.between(1, (width - x0) / 16);
          h  = 16 * log.between(1, (height - y0) / 16);
        end else begin
          x0 = log.below(width - 4);
          y0 = log.below(height - 4);
          w  = log.between(4, width - x0);
          h  = log.between(4, height - y0);
        end
        frame_text = {
          frame_text,
          $sformatf("; %0dx%0d at (%0d,%0d) ", w, h, x0, y0),
          paint(width, x0, y0, w, h, kind)
        };
      end
    endfunction

    //-------------------------------------------------------------------------
    // Job registers and addresses
    //-------------------------------------------------------------------------
    // A free 1 MB slot above the kernels and the default regions
    function bit [31:0] free_slot();
      int unsigned slot;
      bit used;
      do begin
        slot = log.between(16, 4000);
        used = 1'b0;
        foreach (slots_used[i]) if (slots_used[i] == slot) used = 1'b1;
      end while (used);
      slots_used.push_back(slot);
      return slot << 20;
    endfunction

    // An 8-byte aligned offset in a slot, often close to a 4 KB page end
    function bit [31:0] slot_offset();
      bit [31:0] page = 32'h1000 * log.below(16);
      case (log.below(
          5
      ))
        0: return page;
        1: return page + 32'hFF8;
        2: return page + 32'h1000 - 8 * log.between(1, 40);
        default: return 8 * log.below(32'h2000);
      endcase
    endfunction

    function int unsigned map_bytes(ngb_job_t job);
      return 8 * (((job.width / 16) * (job.height / 16) + 1) / 2);
    endfunction

    static function bit overlaps(bit [31:0] base_a, int unsigned bytes_a, bit [31:0] base_b,
                                 int unsigned bytes_b);
      return base_a < base_b + bytes_b && base_b < base_a + bytes_a;
    endfunction

    // Move one region across 0x8000_0000 or to the top page below 0xFFFF_F000
    function void special_region(ref ngb_job_t job);
      int unsigned image_bytes = job.width * job.height;
      int unsigned which = log.below(3);
      int unsigned bytes = which == 2 ? map_bytes(job) : image_bytes;
      bit [31:0] base;
      if (log.chance(50)) base = 32'h8000_0000 - 8 * log.between(1, bytes / 8 - 1);
      else base = (32'hFFFF_F000 - bytes - 8 * log.below(64)) & ~32'h7;
      case (which)
        0: begin
          if (overlaps(
                  base, bytes, job.image_base, image_bytes
              ) || overlaps(
                  base, bytes, job.map_base, map_bytes(job)
              ))
            return;
          job.frame_base = base;
        end
        1: begin
          if (overlaps(
                  base, bytes, job.frame_base, image_bytes
              ) || overlaps(
                  base, bytes, job.map_base, map_bytes(job)
              ))
            return;
          job.image_base = base;
        end
        default: begin
          if (overlaps(
                  base, bytes, job.frame_base, image_bytes
              ) || overlaps(
                  base, bytes, job.image_base, image_bytes
              ))
            return;
          job.map_base = base;
        end
      endcase
    endfunction

    // Place frame, image and map apart, sometimes back to back
    function void place_regions(ref ngb_job_t job);
      int unsigned image_bytes = job.width * job.height;
      int unsigned gap = log.chance(50) ? 0 : 8 * log.between(1, 600);
      slots_used.delete();
      job.frame_base = free_slot() + slot_offset();
      case (log.below(
          4
      ))
        0: begin
          job.image_base = free_slot() + slot_offset();
          job.map_base   = free_slot() + slot_offset();
        end
        1: begin
          job.image_base = free_slot() + slot_offset();
          job.map_base   = job.image_base + image_bytes + gap;
        end
        2: begin
          job.map_base   = free_slot() + slot_offset();
          job.image_base = job.map_base + map_bytes(job) + gap;
        end
        default: begin
          job.image_base = job.frame_base + image_bytes + gap;
          job.map_base   = job.image_base + image_bytes + 8 * log.below(3);
        end
      endcase
      if (log.chance(15)) special_region(job);
    endfunction

    function ngb_job_t random_job(int unsigned width, int unsigned height);
      ngb_job_t job;
      job.width = width;
      job.height = height;
      // Mostly the usual ranges, now and then anywhere in the field
      job.variance_threshold = log.chance(5) ? log.below(65536) : log.between(0, 400);
      job.coherence_threshold = log.chance(5) ? log.below(256) : log.between(0, 120);
      job.target_deviation = log.chance(5) ? log.below(256) : log.between(10, 80);
      job.default_frequency = log.between(0, 7);
      case (log.below(
          6
      ))
        0: job.output_shift = 0;
        1: job.output_shift = 1;
        2, 3: job.output_shift = log.between(11, 14);
        4: job.output_shift = log.chance(40) ? log.between(21, 31) : log.between(0, 20);
        default: job.output_shift = log.between(0, 20);
      endcase
      job.output_offset = log.between(0, 255);
      job.fill_value = log.between(0, 255);
      job.kernel_base = kernel_base;
      place_regions(job);
      return job;
    endfunction

    function int unsigned random_width();
      return 16 * log.between(4, 16);
    endfunction

    function int unsigned random_height();
      return 16 * log.between(4, 25);
    endfunction

    function string job_text(ngb_job_t job);
      return $sformatf(
          "VAR %0d COH %0d TARGET_DEV %0d DEFAULT_FREQ %0d OUT_SHIFT %0d OUT_OFFSET %0d FILL %0d, frame 0x%08h image 0x%08h map 0x%08h",
          job.variance_threshold,
          job.coherence_threshold,
          job.target_deviation,
          job.default_frequency,
          job.output_shift,
          job.output_offset,
          job.fill_value,
          job.frame_base,
          job.image_base,
          job.map_base
      );
    endfunction

    //-------------------------------------------------------------------------
    // Backpressure
    //-------------------------------------------------------------------------
    function void random_backpressure();
      ngb_axi_read_slave  reader = env.reader;
      ngb_axi_write_slave writer = env.writer;
      reader.ar_ready_percent = log.chance(25) ? 100 : log.between(15, 100);
      reader.r_gap_percent = log.chance(25) ? 0 : log.between(1, 60);
      reader.latency_min = log.between(1, 4);
      reader.latency_max = reader.latency_min + log.between(0, 60);
      reader.stall_percent = log.chance(30) ? 1 : 0;
      reader.stall_min = log.between(20, 100);
      reader.stall_max = log.between(100, 800);
      writer.aw_ready_percent = log.chance(25) ? 100 : log.between(15, 100);
      writer.w_ready_percent = log.chance(25) ? 100 : log.between(20, 100);
      writer.latency_min = log.between(1, 4);
      writer.latency_max = writer.latency_min + log.between(0, 50);
      writer.stall_percent = log.chance(30) ? 1 : 0;
      writer.stall_min = log.between(20, 100);
      writer.stall_max = log.between(100, 800);
      env.stream.gap_percent = log.chance(25) ? 0 : log.between(1, 70);
      pressure_text = $sformatf(
          "AR %0d%% R gap %0d%% R latency %0d-%0d R stalls %0d, AW %0d%% W %0d%% B latency %0d-%0d W stalls %0d, TVALID gap %0d%%",
          reader.ar_ready_percent,
          reader.r_gap_percent,
          reader.latency_min,
          reader.latency_max,
          reader.stall_percent,
          writer.aw_ready_percent,
          writer.w_ready_percent,
          writer.latency_min,
          writer.latency_max,
          writer.stall_percent,
          env.stream.gap_percent
      );
    endfunction

    // Hold one channel for a number of cycles from now
    function void long_stall(stall_e channel, int unsigned length);
      int unsigned release_cycle = log.cycle + length;
      case (channel)
        STALL_AR: env.reader.ar_stall_until = release_cycle;
        STALL_R:  env.reader.r_stall_until = release_cycle;
        STALL_AW: env.writer.aw_stall_until = release_cycle;
        STALL_W:  env.writer.w_stall_until = release_cycle;
        STALL_B:  env.writer.b_stall_until = release_cycle;
        default:  env.stream.gap_until = release_cycle;
      endcase
      log.note($sformatf("long stall of %s for %0d cycles", channel.name(), length));
    endfunction

    //-------------------------------------------------------------------------
    // Job helpers
    //-------------------------------------------------------------------------
    function int unsigned job_estimate(ngb_job_t job);
      return 2 * job.width * job.height;
    endfunction

    // Predict a job and arm the bus models, with junk beats around a stream frame
    function void prepare(ngb_job_t job, string what);
      log.note($sformatf("%s: %0d x %0d, %s", what, job.width, job.height, job_text(job)));
      log.note($sformatf("%s: frame %s", what, frame_text));
      log.note($sformatf("%s: backpressure %s", what, pressure_text));
      void'(env.board.predict(frame_case, job));
      env.writer.set_regions(job.image_base, job.width, job.height, job.map_base,
                             (job.width / 16) * (job.height / 16));
      if (job.quad) env.writer.set_odd_region(job.odd_base);
`ifdef NGB_STREAM
      junk_left   = env.stream.beats.size();
      junk_before = log.chance(70) ? log.between(1, 40) : 0;
      junk_after  = log.chance(70) ? log.between(1, 12) : 0;
      log.note($sformatf(
               "%s: %0d junk beats before TUSER (%0d left from the last job), %0d after the frame",
               what,
               junk_before + junk_left,
               junk_left,
               junk_after
               ));
      env.stream.taken = 0;
      for (int unsigned i = 0; i < junk_before; i++)
      env.stream.push_beat(log.next(), 1'b0, log.chance(20));
      env.stream.push_frame(frame_case.frame, job.width, job.height);
      for (int unsigned i = 0; i < junk_after; i++)
      env.stream.push_beat(log.next(), 1'b0, log.chance(20));
`else
      env.place_frame(frame_case, job);
      env.reader.set_frame(job.frame_base, job.width, job.height);
`endif
    endfunction

    // Start a job, sometimes with DONE disabled so that the end is polled in STATUS
    task automatic start_job(bit enable_interrupts = 1'b1, bit allow_polling = 1'b0);
      if (enable_interrupts) begin
        bit [31:0] enable = 32'hF;
        polling = allow_polling && log.chance(20);
        if (polling) enable = log.below(16) & ~IRQ_DONE;
        env.write(REG_IRQ_ENABLE, enable);
      end
      env.write(REG_CTRL, CMD_START);
      job_start = log.cycle;
    endtask

    // Lower QREQn during a job; it must be denied
    task automatic q_deny_step(ref int q_state, input string what);
      case (q_state)
        1: begin
          if (!vif.qacceptn) begin
            log.fail($sformatf("%s: Q-channel request accepted during a job", what));
            vif.qreqn = 1'b1;
            q_state   = 2;
          end else if (vif.qdeny) begin
            vif.qreqn = 1'b1;
            q_state   = 2;
          end
        end
        2: if (vif.qacceptn && !vif.qdeny) q_state = 3;
        default: ;
      endcase
    endtask

    // Wait for the end of a job, with a long stall, register writes, a Q-channel request
    // and an abort on the way
    task automatic wait_job(ngb_job_t job, string what, int unsigned abort_delay = 0,
                            bit with_abort = 1'b0, output int unsigned end_cycle,
                            output int unsigned abort_cycle);
      int unsigned stall_at = 0;
      int unsigned stall_length = 0;
      stall_e stall_channel;
      int unsigned rewrite_at = 0;
      int unsigned q_at = 0;
      int q_state = 0;
      int unsigned bound;
      bit stalled = 1'b0;
      bit aborted = 1'b0;
      bit irq_seen = 1'b0;
      int unsigned next_poll = 0;
      int unsigned qactive_low = 0;
      bit [3:0] last_phase = PHASE_CHECK;
      if (log.chance(40)) begin
`ifdef NGB_STREAM
        stall_channel = log.chance(50) ? STALL_STREAM : stall_e'(STALL_AW + log.below(3));
`else
        stall_channel = stall_e'(log.below(5));
`endif
        stall_at = log.between(1, job_estimate(job));
        stall_length = log.between(1000, 6000);
      end
      queued_written = 1'b0;
      if (queue_registers) rewrite_at = log.between(1, job_estimate(job) / 2);
      else if (log.chance(30)) rewrite_at = log.between(1, job_estimate(job));
      if (log.chance(25)) q_at = log.between(1, job_estimate(job));
      bound = 60_000 + 20 * job.width * job.height + stall_length;
      abort_cycle = 0;
      if (polling) log.note("DONE interrupt disabled, STATUS polled");
      while (polling || vif.irq !== 1'b1) begin
        if (log.cycle - job_start > bound) begin
          log.fail($sformatf("%s: no interrupt within %0d cycles", what, bound));
          break;
        end
        if (stall_length > 0 && !stalled && log.cycle - job_start >= stall_at) begin
          long_stall(stall_channel, stall_length);
          stalled = 1'b1;
        end
        if (q_at > 0 && q_state == 0 && log.cycle - job_start >= q_at) begin
          log.note("Q-channel request during the job");
          vif.qreqn = 1'b0;
          q_state   = 1;
        end
        q_deny_step(q_state, what);
        // QACTIVE high while the job runs, allowing a few cycles at start and end
        if (!vif.qactive && vif.irq !== 1'b1 && log.cycle - job_start > 4) qactive_low++;
        else qactive_low = 0;
        if (qactive_low == 4 && !polling)
          log.fail($sformatf("%s: QACTIVE low during the job", what));
        if (polling) begin
          if (vif.irq === 1'b1 && !irq_seen) begin
            log.fail($sformatf("%s: o_irq high with DONE disabled", what));
            irq_seen = 1'b1;
          end
          if (log.cycle >= next_poll) begin
            bit [31:0] status;
            env.read(REG_STATUS, status);
            next_poll = log.cycle + 40;
            // Phases only move forward, from check to drain
            if (status[0] && (status[7:4] < last_phase || status[7:4] > PHASE_DRAIN ||
                              status[7:4] == PHASE_IDLE || status[1] || !status[2]))
              log.fail($sformatf("%s: STATUS 0x%0h after phase %0d", what, status, last_phase));
            if (!status[0] && status[7:4] != PHASE_IDLE)
              log.fail($sformatf("%s: STATUS 0x%0h, phase not idle at the end", what, status));
            last_phase = status[7:4];
            if (!status[0]) break;
            continue;
          end
        end
        if (rewrite_at > 0 && !queued_written && log.cycle - job_start >= rewrite_at) begin
          // Firmware writes the next job while this one runs
          if (queue_registers) begin
            log.note("registers of the next job written during the job");
            env.write_job(queued_registers);
          end else begin
            log.note("job registers rewritten during the job");
            env.write_job(random_job(random_width(), random_height()));
          end
          queued_written = 1'b1;
          continue;
        end
        if (abort_after_error >= 0 && !aborted) begin
          int error_cycle = env.writer.error_cycle >= 0 ? env.writer.error_cycle :
              env.reader.error_cycle;
          if (error_cycle >= 0 && log.cycle >= error_cycle + abort_after_error) with_abort = 1'b1;
        end
        if (with_abort && !aborted && log.cycle - job_start >= abort_delay) begin
          env.write(REG_CTRL, CMD_ABORT);
          abort_cycle = log.cycle;
          // Allow 4 cycles from the accepting edge for the abort to reach the masters
          env.writer.stop_cycle = log.cycle + 4;
          env.reader.stop_cycle = log.cycle + 4;
          aborted = 1'b1;
          continue;
        end
        @(negedge vif.clk);
        #READ_TIME;
      end
      end_cycle = log.cycle;
      // Finish a request still open, which IRQ_STATUS now denies
      for (int i = 0; i < 60 && q_state inside {1, 2}; i++) begin
        @(negedge vif.clk);
        #READ_TIME;
        q_deny_step(q_state, what);
      end
      if (q_state inside {1, 2}) begin
        log.fail($sformatf("%s: Q-channel request not answered", what));
        vif.qreqn = 1'b1;
      end
      // Release a stall that outlives the job
      env.reader.ar_stall_until = 0;
      env.reader.r_stall_until = 0;
      env.writer.aw_stall_until = 0;
      env.writer.w_stall_until = 0;
      env.writer.b_stall_until = 0;
      env.stream.gap_until = 0;
    endtask

    // Counters of a finished job, checked against the job count and shown
    task automatic check_counters(string what);
      bit [31:0] cycles[8];
      bit [31:0] enables[12];
      int unsigned phases = 0;
      for (int i = 0; i < 8; i++) env.read(REG_CYCLES + 4 * i, cycles[i]);
      for (int i = 0; i < 12; i++) env.read(REG_ENABLES + 4 * i, enables[i]);
      foreach (enables[i])
        if (enables[i] > cycles[0])
          log.fail($sformatf(
                   "%s: enable counter 0x%03h is %0d, over the job count %0d",
                   what,
                   REG_ENABLES + 4 * i,
                   enables[i],
                   cycles[0]
                   ));
      for (int i = 1; i < 8; i++) phases += cycles[i];
      log.note($sformatf(
               "%s: %0d cycles (fill %0d, pass 1 %0d, field %0d, pass 2 %0d, fill-in %0d, pass 3 %0d, drain %0d)",
               what,
               cycles[0],
               cycles[1],
               cycles[2],
               cycles[3],
               cycles[4],
               cycles[5],
               cycles[6],
               cycles[7]
               ));
      if (cycles[0] < phases)
        log.fail(
            $sformatf(
            "%s: job counter %0d below the sum %0d of the phase counters", what, cycles[0], phases
            ));
    endtask

    // Check the memory after a job that ended with DONE, in zero time
    function void check_memory(ngb_job_t job, string what);
      env.check_done(job, what);
`ifdef NGB_STREAM
      if (env.stream.beats.size() != junk_after)
        log.fail($sformatf(
                 "%s: %0d beats left in the source, expected the %0d after the frame",
                 what,
                 env.stream.beats.size(),
                 junk_after
                 ));
      if (env.stream.taken != junk_left + junk_before + job.width * job.height / 2)
        log.fail($sformatf(
                 "%s: %0d beats taken, expected %0d",
                 what,
                 env.stream.taken,
                 junk_left + junk_before + job.width * job.height / 2
                 ));
      if (vif.tready) log.fail($sformatf("%s: TREADY high after the job", what));
`endif
    endfunction

    // Check the registers after a job that ended with DONE while the block is idle
    task automatic check_idle(ngb_job_t job, string what, int unsigned end_cycle);
      env.expect_irq_status(IRQ_DONE, what);
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
      env.expect_read(REG_STATUS, 0, {what, ": STATUS"}, STATUS_BUSY | STATUS_KLOAD_BUSY | 32'hF0);
      check_counters(what);
      log.note($sformatf(
               "%s: done in %0d cycles, %0d of %0d blocks foreground, %0d errors so far",
               what,
               end_cycle - job_start,
               env.board.foreground_blocks(),
               (job.width / 16) * (job.height / 16),
               log.errors
               ));
    endtask

    // Run a job that must end with DONE, bit exact
    task automatic clean_job(ngb_job_t job, string what);
      int unsigned end_cycle;
      int unsigned abort_cycle;
      prepare(job, what);
      env.write_job(job);
      start_job();
      wait_job(job, what, 0, 1'b0, end_cycle, abort_cycle);
      check_memory(job, what);
      check_idle(job, what, end_cycle);
    endtask

    // Request power-down between jobs, try a START while stopped, return to run
    task automatic q_stop_between_jobs();
      bit error;
      int unsigned start = log.cycle;
      log.note("Q-channel request between jobs");
      @(negedge vif.clk);
      vif.qreqn = 1'b0;
      while (vif.qacceptn && !vif.qdeny && log.cycle - start < 40) begin
        @(negedge vif.clk);
        #READ_TIME;
      end
      if (vif.qacceptn) log.fail("Q-channel request between jobs not accepted");
      env.apb.write(REG_CTRL, CMD_START, error);
      if (!error) log.fail("START accepted in the stopped state");
      @(negedge vif.clk);
      vif.qreqn = 1'b1;
      start = log.cycle;
      while (!(vif.qacceptn && !vif.qdeny) && log.cycle - start < 40) begin
        @(negedge vif.clk);
        #READ_TIME;
      end
      if (!vif.qacceptn) log.fail("Q-channel did not return to run");
      env.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after the refused START");
      env.expect_read(REG_STATUS, 0, "STATUS after the return to run",
                      STATUS_BUSY | STATUS_STOPPED);
    endtask

    // Reset and load the kernels
    task automatic bring_up(int unsigned reset_cycles = 8);
      ngb_job_t job;
      job.kernel_base = kernel_base;
      env.reset(reset_cycles);
      env.load_kernels(job, env.board.kernels);
    endtask

    // Load the kernels again from a new base that crosses 4 KB pages
    task automatic reload_kernels();
      ngb_job_t job;
      kernel_base = 32'h0020_0000 + 32'h1000 * log.below(64) + 8 * log.between(1, 511);
      job.kernel_base = kernel_base;
      log.note($sformatf("kernels loaded again from 0x%08h", kernel_base));
      mix_kernels();
      env.load_kernels(job, env.board.kernels);
    endtask

    // Sizes of random_jobs: extremes and repeats of the previous size
    function void pick_size(int unsigned index, ref int unsigned width, ref int unsigned height);
      case (index)
        1: begin
          width  = 64;
          height = 400;
        end
        3: begin
          width  = 256;
          height = 64;
        end
        6: begin
          width  = 256;
          height = 400;
        end
        8: begin
          width  = 64;
          height = 64;
        end
        2, 4, 9: ;
        default: begin
          if (index == 0 || !log.chance(40)) begin
            width  = random_width();
            height = random_height();
          end
        end
      endcase
    endfunction

    // Registers of job index in random_jobs
    function ngb_job_t next_job(int unsigned index, ref int unsigned width,
                                ref int unsigned height);
      ngb_job_t job;
      pick_size(index, width, height);
      job = random_job(width, height);
`ifdef NGB_STREAM
      // The stream build ignores FRAME_BASE, so an unaligned one must not matter
      if (log.chance(50)) job.frame_base = log.next();
`endif
      return job;
    endfunction

    //-------------------------------------------------------------------------
    // random_jobs and random_jobs_stream
    //-------------------------------------------------------------------------
    task automatic test_random_jobs(int unsigned count);
      int unsigned width = 0;
      int unsigned height = 0;
      int unsigned end_cycle;
      int unsigned abort_cycle;
      bit queued = 1'b0;
      ngb_job_t job;
      ngb_job_t next;
      string names[$] = '{
          "loop_256x400",
          "whorl_256x400",
          "delta_256x400",
          "dry_256x400",
          "partial_256x400",
          "mixed_256x400",
          "noisy_160x240",
          "nopeaks_128x128",
          "edges_checker_256x400",
          "corners_128x112"
      };
      env.cycle_limit = 4_000_000;
      load_sources(names);
`ifdef NGB_STREAM
      mix_kernels();
`endif
      bring_up();
      for (int unsigned index = 0; index < count; index++) begin
        string what = $sformatf("job %0d", index);
        if (!queued) begin
`ifndef NGB_STREAM
          if (index == 7) reload_kernels();
`endif
          job = next_job(index, width, height);
          build_frame(width, height, what);
          random_backpressure();
          prepare(job, what);
          env.write_job(job);
          start_job(1'b1, 1'b1);
        end
        // Sometimes write the next job during this one and start it at once after DONE
        queue_registers = index + 1 < count && log.chance(35);
`ifndef NGB_STREAM
        if (index + 1 == 7) queue_registers = 1'b0;
`endif
        if (queue_registers) begin
          next = next_job(index + 1, width, height);
          queued_registers = next;
        end
        wait_job(job, what, 0, 1'b0, end_cycle, abort_cycle);
        check_memory(job, what);
        if (queue_registers) begin
          string next_what = $sformatf("job %0d", index + 1);
          int unsigned previous_start = job_start;
          if (!queued_written) env.write_job(next);
          build_frame(width, height, next_what);
          random_backpressure();
          prepare(next, next_what);
          start_job(1'b0);
          log.note($sformatf(
                   "%s: started %0d cycles after the interrupt of %s",
                   next_what,
                   log.cycle - end_cycle,
                   what
                   ));
          begin
            bit [31:0] count;
            env.read(REG_CYCLES, count);
            if (count > 20)
              log.fail($sformatf(
                       "%s: job counter %0d right after START, not cleared", next_what, count));
          end
          env.expect_irq_status(IRQ_DONE, {what, ", read during the next job"});
          env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
          env.wait_cycles(2);
          log.note($sformatf(
                   "%s: done in %0d cycles, %0d errors so far",
                   what,
                   end_cycle - previous_start,
                   log.errors
                   ));
          job = next;
          queued = 1'b1;
        end else begin
          check_idle(job, what, end_cycle);
          if (log.chance(20)) q_stop_between_jobs();
          queued = 1'b0;
        end
        queue_registers = 1'b0;
      end
    endtask

    //-------------------------------------------------------------------------
    // random_frames_stream
    //-------------------------------------------------------------------------
`ifdef NGB_STREAM
    // Break one beat of the queued frame: TLAST missing or early, or TUSER after the first beat
    function string break_frame(ngb_job_t job, int unsigned first);
      int unsigned line_beats = job.width / 2;
      int unsigned line = log.below(job.height);
      int unsigned index;
      case (log.below(
          3
      ))
        0: begin
          index = first + line * line_beats + line_beats - 1;
          env.stream.beats[index].last = 1'b0;
          return $sformatf("TLAST missing at the end of line %0d (beat %0d)", line, index - first);
        end
        1: begin
          index = first + line * line_beats + log.below(line_beats - 1);
          env.stream.beats[index].last = 1'b1;
          return $sformatf("TLAST early in line %0d (beat %0d)", line, index - first);
        end
        default: begin
          index = first + log.between(1, job.height * line_beats - 1);
          env.stream.beats[index].user = 1'b1;
          return $sformatf(
              "TUSER on beat %0d (line %0d)", index - first, (index - first) / line_beats
          );
        end
      endcase
    endfunction

    task automatic test_random_frames_stream(int unsigned rounds);
      string names[$] = '{"loop_256x400", "whorl_256x400", "partial_256x400", "noisy_160x240"};
      env.cycle_limit = 4_000_000;
      load_sources(names);
      bring_up();
      for (int unsigned round = 0; round < rounds; round++) begin
        string what = $sformatf("round %0d", round);
        ngb_job_t job = random_job(random_width(), random_height());
        int unsigned end_cycle;
        int unsigned abort_cycle;
        int unsigned writes_before;
        bit user_left = 1'b0;
        string fault;
        build_frame(job.width, job.height, what);
        random_backpressure();
        prepare(job, what);
        fault = break_frame(job, junk_left + junk_before);
        log.note($sformatf("%s: malformed frame, %s", what, fault));
        env.write_job(job);
        writes_before = env.aw_valid_cycles + env.w_valid_cycles;
        start_job();
        wait_job(job, what, 0, 1'b0, end_cycle, abort_cycle);
        env.expect_irq_status(IRQ_ERROR, what);
        expect_log(CAUSE_FRAME, 0, 1, what);
        if (env.aw_valid_cycles + env.w_valid_cycles != writes_before)
          log.fail($sformatf("%s: writes after a malformed frame", what));
        if (vif.tready) log.fail($sformatf("%s: TREADY high after the job ended", what));
        log.note($sformatf(
                 "%s: %0d beats taken, %0d left in the source",
                 what,
                 env.stream.taken,
                 env.stream.beats.size()
                 ));
        env.expect_read(REG_STATUS, 0, {what, ": STATUS"}, STATUS_BUSY | 32'hF0);
        // The sensor either stops or goes on with the rest of the broken frame
        foreach (env.stream.beats[i]) if (env.stream.beats[i].user) user_left = 1'b1;
        if (user_left || log.chance(50)) env.stream.clear();
        while (env.stream.beats.size() > 3000) void'(env.stream.beats.pop_back());
        if (log.chance(50)) begin
          job = random_job(random_width(), random_height());
          build_frame(job.width, job.height, {what, ", clean job"});
        end
        random_backpressure();
        clean_job(job, {what, ", clean job"});
      end
    endtask
`else
    task automatic test_random_frames_stream(int unsigned rounds);
      log.fail("random_frames_stream runs in the stream build only");
    endtask
`endif

    //-------------------------------------------------------------------------
    // random_errors
    //-------------------------------------------------------------------------
    // Pick one 8-byte word of a region, a second one mostly a few bursts after the first
    function ngb_error_range_t error_word(bit [31:0] base, int unsigned bytes, bit [1:0] resp,
                                          bit [31:0] first = 0, bit second = 1'b0);
      ngb_error_range_t range;
      if (second) begin
        int unsigned offset = first - base + 8 * log.between(16, 80);
        if (log.chance(40) || offset >= bytes) offset = 8 * log.below(bytes / 8);
        range.low = base + offset;
      end else begin
        range.low = base + 8 * log.below(bytes / 8);
      end
      range.high = range.low + 7;
      range.resp = resp;
      return range;
    endfunction

    // Check the error log, overflow set exactly when a second error came
    task automatic expect_log(bit [3:0] cause, bit [31:0] address, int unsigned errors,
                              string what);
      bit [31:0] value;
      env.read(REG_ERR_CAUSE, value);
      if (value[3:0] != cause || value[8] != (errors > 1) || (value & 32'hFFFF_FEF0) != 0)
        log.fail($sformatf(
                 "%s: ERR_CAUSE 0x%0h after %0d error responses, expected cause %0d, OVERFLOW %0d",
                 what,
                 value,
                 errors,
                 cause,
                 errors > 1
                 ));
      env.read(REG_ERR_ADDR, value);
      if (value != address)
        log.fail($sformatf("%s: ERR_ADDR 0x%08h, expected 0x%08h", what, value, address));
      env.write(REG_ERR_CAUSE, 0);
    endtask

    // Job with a read or write error
    task automatic error_job(ngb_job_t job, fault_e fault, string what);
      int unsigned end_cycle;
      int unsigned abort_cycle;
      int unsigned aw_before;
      int unsigned errors_before;
      bit two = log.chance(40);
      bit [1:0] resp = fault inside {FAULT_READ_SLVERR, FAULT_WRITE_SLVERR} ?
          AXI_RESP_SLVERR : AXI_RESP_DECERR;
      prepare(job, what);
      if (fault inside {FAULT_READ_SLVERR, FAULT_READ_DECERR}) begin
        env.reader.error_ranges.push_back(error_word(job.frame_base, job.width * job.height, resp));
        if (two)
          env.reader.error_ranges.push_back(
              error_word(
              job.frame_base, job.width * job.height, resp, env.reader.error_ranges[0].low, 1'b1));
        foreach (env.reader.error_ranges[i])
        log.note($sformatf(
                 "%s: %s on the frame read beat at 0x%08h (row %0d)",
                 what,
                 resp == AXI_RESP_SLVERR ? string'("SLVERR") : string'("DECERR"),
                 env.reader.error_ranges[i].low,
                 (env.reader.error_ranges[i].low - job.frame_base) / job.width
                 ));
      end else begin
        bit [31:0] base = job.image_base;
        int unsigned bytes = job.width * job.height;
        if (log.chance(25)) begin
          base  = job.map_base;
          bytes = map_bytes(job);
        end
        env.writer.error_ranges.push_back(error_word(base, bytes, resp));
        if (two)
          env.writer.error_ranges.push_back(
              error_word(base, bytes, resp, env.writer.error_ranges[0].low, 1'b1));
        foreach (env.writer.error_ranges[i])
        log.note($sformatf(
                 "%s: %s on the write burst holding 0x%08h (%s)",
                 what,
                 resp == AXI_RESP_SLVERR ? string'("SLVERR") : string'("DECERR"),
                 env.writer.error_ranges[i].low,
                 base == job.map_base ? string'("map") : string'("image")
                 ));
      end
      env.write_job(job);
      aw_before = env.aw_valid_cycles + env.w_valid_cycles;
      errors_before = env.reader.error_beats;
      if (log.chance(30)) begin
        abort_after_error = log.below(9);
        log.note($sformatf(
                 "%s: ABORT %0d cycles after the first error response", what, abort_after_error));
      end
      start_job();
      wait_job(job, what, 0, 1'b0, end_cycle, abort_cycle);
      if (abort_after_error >= 0) begin
        // Expect ABORTED only for an ABORT accepted before the edge of the first failing
        // response. An ABORT on that edge or later, or one never written, leaves ERROR.
        int error_edge = env.writer.error_cycle >= 0 ? env.writer.error_cycle :
            env.reader.error_cycle;
        bit abort_first = abort_cycle != 0 && error_edge >= 0 && int'(abort_cycle) < error_edge;
        bit [31:0] expected = abort_first ? IRQ_ABORTED : IRQ_ERROR;
        bit [31:0] status;
        env.read(REG_IRQ_STATUS, status);
        env.write(REG_IRQ_STATUS, status);
        log.note($sformatf(
                 "%s: ended with IRQ_STATUS 0x%0h, first error response at edge %0d, ABORT at edge %0d",
                 what,
                 status,
                 error_edge,
                 abort_cycle == 0 ? -1 : int'(abort_cycle)
                 ));
        if (status != expected)
          log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected 0x%0h", what, status, expected));
        abort_after_error = -1;
      end else begin
        env.expect_irq_status(IRQ_ERROR, what);
      end
      if (fault inside {FAULT_READ_SLVERR, FAULT_READ_DECERR}) begin
        int unsigned errors = env.reader.error_beats - errors_before;
        if (errors == 0) log.fail($sformatf("%s: the read error was never given", what));
        expect_log(CAUSE_READ, env.reader.first_error_address, errors, what);
        if (env.reader.bursts.size() != 0)
          log.fail(
              $sformatf(
              "%s: %0d read bursts outstanding after the job ended", what, env.reader.bursts.size()
              ));
        if (env.aw_valid_cycles + env.w_valid_cycles != aw_before)
          log.fail($sformatf("%s: writes after a frame read error", what));
        log.note($sformatf("%s: %0d error beats given", what, errors));
      end else begin
        if (env.writer.error_responses == 0)
          log.fail($sformatf("%s: the write error was never given", what));
        expect_log(CAUSE_WRITE, env.writer.first_error_address, env.writer.error_responses, what);
        env.check_partial(job, what);
        log.note($sformatf(
                 "%s: %0d bytes written, %0d error responses",
                 what,
                 env.writer.written_bytes(),
                 env.writer.error_responses
                 ));
      end
      env.expect_read(REG_STATUS, 0, {what, ": STATUS"}, STATUS_BUSY | STATUS_KLOAD_BUSY | 32'hF0);
      env.reader.error_ranges.delete();
      env.writer.error_ranges.delete();
    endtask

    // Job aborted at a random cycle
    task automatic abort_job(ngb_job_t job, string what);
      int unsigned end_cycle;
      int unsigned abort_cycle;
      int unsigned delay;
      bit [31:0] status;
      if (log.chance(15)) delay = log.below(40);
      else delay = log.below(job_estimate(job));
      prepare(job, what);
      log.note($sformatf("%s: ABORT %0d cycles after START", what, delay));
      env.write_job(job);
      start_job();
      wait_job(job, what, delay, 1'b1, end_cycle, abort_cycle);
      env.read(REG_IRQ_STATUS, status);
      env.write(REG_IRQ_STATUS, status);
      if (status == IRQ_DONE) begin
        // The job ended before the abort reached it
        log.note($sformatf("%s: the job ended at cycle %0d, before the abort", what, end_cycle));
        if (abort_cycle != 0 && end_cycle > abort_cycle + 2)
          log.fail($sformatf(
                   "%s: DONE %0d cycles after the ABORT write", what, end_cycle - abort_cycle));
        env.check_done(job, what);
      end else if (status == IRQ_ABORTED) begin
        env.check_partial(job, what);
        if (env.reader.bursts.size() != 0)
          log.fail($sformatf(
                   "%s: %0d read bursts outstanding after the abort", what, env.reader.bursts.size()
                   ));
        log.note($sformatf(
                 "%s: aborted, %0d bytes written, interrupt %0d cycles after the ABORT write",
                 what,
                 env.writer.written_bytes(),
                 end_cycle - abort_cycle
                 ));
      end else begin
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected DONE or ABORTED", what, status));
      end
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE after an abort"});
      env.expect_read(REG_ERR_ADDR, 0, {what, ": ERR_ADDR after an abort"});
      env.expect_read(REG_STATUS, 0, {what, ": STATUS"}, STATUS_BUSY | STATUS_KLOAD_BUSY | 32'hF0);
    endtask

`ifndef NGB_STREAM
    // Kernel load with a read error, then a refused START and a clean load
    task automatic kernel_error(ngb_job_t job, string what);
      ngb_job_t load;
      int unsigned errors_before = env.reader.error_beats;
      int unsigned errors;
      int unsigned ar_before;
      bit [31:0] value;
      kernel_base = 32'h0020_0000 + 32'h1000 * log.below(64) + 8 * log.between(1, 511);
      load.kernel_base = kernel_base;
      env.place_kernels(env.board.kernels, kernel_base);
      env.reader.set_kernels(kernel_base);
      env.reader.error_per_beat = 1'b1;
      env.reader.error_ranges.push_back(
          error_word(kernel_base, KERNEL_BYTES, log.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR
          ));
      if (log.chance(40))
        env.reader.error_ranges.push_back(
            error_word(
            kernel_base, KERNEL_BYTES, AXI_RESP_SLVERR, env.reader.error_ranges[0].low, 1'b1));
      log.note($sformatf("%s: %0d x %0d, %s", what, job.width, job.height, job_text(job)));
      foreach (env.reader.error_ranges[i])
        log.note($sformatf(
                 "%s: kernel load from 0x%08h, error on the beat at 0x%08h",
                 what,
                 kernel_base,
                 env.reader.error_ranges[i].low
                 ));
      env.write(REG_KERNEL_BASE, kernel_base);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_KLOAD);
      env.wait_irq(40000, what);
      env.expect_irq_status(IRQ_KLOAD_DONE | IRQ_ERROR, what);
      errors = env.reader.error_beats - errors_before;
      if (errors == 0) log.fail($sformatf("%s: the kernel read error was never given", what));
      expect_log(CAUSE_KERNEL_READ, env.reader.first_error_address, errors, what);
      if (env.reader.bursts.size() != 0)
        log.fail($sformatf(
                 "%s: %0d read bursts outstanding after the load", what, env.reader.bursts.size()));
      env.expect_read(REG_KVALID, 0, {what, ": KVALID after a failed load"});
      env.reader.error_ranges.delete();
      log.note($sformatf("%s: START must fail with KERNELS", what));
      env.write_job(job);
      ar_before = env.ar_valid_cycles;
      env.write(REG_CTRL, CMD_START);
      env.wait_irq(20, what);
      env.expect_irq_status(IRQ_ERROR, {what, ": START without kernels"});
      expect_log(CAUSE_KERNELS, 0, 1, {what, ": START without kernels"});
      if (env.ar_valid_cycles != ar_before)
        log.fail($sformatf("%s: read traffic after a START without kernels", what));
      log.note($sformatf("%s: clean kernel load", what));
      env.load_kernels(load, env.board.kernels);
    endtask
`endif

    // New kernel base that crosses 4 KB pages, kernels placed there
    function void move_kernels();
      kernel_base = 32'h0020_0000 + 32'h1000 * log.below(64) + 8 * log.between(1, 511);
      env.place_kernels(env.board.kernels, kernel_base);
      env.reader.set_kernels(kernel_base);
    endfunction

`ifndef NGB_STREAM
    // Kernel load with an ABORT on the way, which it must ignore because no job runs
    task automatic kernel_abort(string what);
      int unsigned delay = log.below(1000);
      int unsigned start;
      bit [31:0] status;
      move_kernels();
      env.write(REG_KERNEL_BASE, kernel_base);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_KLOAD);
      start = log.cycle;
      while (log.cycle - start < delay && vif.irq !== 1'b1) env.wait_cycles(1);
      env.read(REG_STATUS, status);
      log.note($sformatf(
               "%s: kernel load from 0x%08h, ABORT %0d cycles after KLOAD (STATUS 0x%0h)",
               what,
               kernel_base,
               log.cycle - start,
               status
               ));
      env.write(REG_CTRL, CMD_ABORT);
      env.wait_irq(40000, what);
      env.expect_irq_status(IRQ_KLOAD_DONE, what);
      env.expect_read(REG_KVALID, 1, {what, ": KVALID"});
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
      if (env.reader.unread_kernel_bytes() != 0)
        log.fail($sformatf("%s: %0d kernel bytes not read", what, env.reader.unread_kernel_bytes()
                 ));
    endtask
`endif

    // START with a bad size or a misaligned base
    task automatic config_error(ngb_job_t job, string what);
      int unsigned ar_before = env.ar_valid_cycles;
      int unsigned aw_before = env.aw_valid_cycles + env.w_valid_cycles;
      bit [3:0] cause = CAUSE_ALIGN;
      int unsigned roll = log.below(6);
      if (roll == 0) job.width = 16 * log.between(4, 15) + log.between(1, 15);
      else if (roll == 1) job.height = 16 * log.between(4, 24) + log.between(1, 15);
      else if (roll == 2) job.width = log.chance(50) ? 16 * log.below(4) : log.between(257, 511);
      else if (roll == 3) job.height = log.chance(50) ? 16 * log.below(4) : log.between(401, 511);
      if (roll < 4) cause = CAUSE_SIZE;
      // Misalign a used base, alone or behind a bad size
      if (roll >= 4 || log.chance(30)) begin
        case (log.below(
            3
        ))
`ifndef NGB_STREAM
          0: job.frame_base = job.frame_base | log.between(1, 7);
`endif
          1: job.image_base = job.image_base | log.between(1, 7);
          default: job.map_base = job.map_base | log.between(1, 7);
        endcase
      end
      log.note($sformatf(
               "%s: START with %0d x %0d, frame 0x%08h image 0x%08h map 0x%08h, expected cause %0d",
               what,
               job.width,
               job.height,
               job.frame_base,
               job.image_base,
               job.map_base,
               cause
               ));
      env.write_job(job);
      env.start_with_config_error(what);
      expect_log(cause, 0, 1, what);
      if (env.ar_valid_cycles != ar_before || env.aw_valid_cycles + env.w_valid_cycles != aw_before)
        log.fail($sformatf("%s: bus traffic after a configuration error", what));
    endtask

    // Reset at a random cycle of a job, then bring the block up again
    task automatic reset_job(ngb_job_t job, string what);
      int unsigned delay = log.below(job_estimate(job));
      int unsigned reset_cycles = log.between(4, 10);
      bit [31:0] data;
      bit error;
      ngb_job_t load;
      prepare(job, what);
      env.write_job(job);
      start_job();
      while (log.cycle - job_start < delay && vif.irq !== 1'b1) env.wait_cycles(1);
      log.note($sformatf(
               "%s: reset for %0d cycles, %0d cycles after START, %0d write bursts in flight",
               what,
               reset_cycles,
               log.cycle - job_start,
               env.writer.outstanding
               ));
      env.reset(reset_cycles);
      env.apb.read(REG_ID, data, error);
      if (error || data != ID_VALUE)
        log.fail($sformatf("%s: first access after reset: ID 0x%08h, PSLVERR %0d", what, data, error
                 ));
      env.expect_read(REG_STATUS, 0, {what, ": STATUS after reset"});
      env.expect_read(REG_IRQ_STATUS, 0, {what, ": IRQ_STATUS after reset"});
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE after reset"});
      env.expect_read(REG_WIDTH, 0, {what, ": WIDTH after reset"});
      void'(env.board.compare(job, 1'b1, env.writer, what));
      log.note($sformatf("%s: %0d bytes written before the reset", what, env.writer.written_bytes()
               ));
      load.kernel_base = kernel_base;
      env.load_kernels(load, env.board.kernels);
    endtask

    task automatic test_random_errors(int unsigned rounds);
      fault_e faults[$];
      env.cycle_limit = 4_000_000;
      load_crop_prints();
      bring_up();
      env.reader.error_per_beat = 1'b1;
      // Every fault once, the rest drawn at random, in a random order
      for (int i = 0; i < rounds; i++) begin
        if (i <= FAULT_RESET) faults.push_back(fault_e'(i));
        else if (log.chance(40)) faults.push_back(FAULT_ABORT);
        else faults.push_back(fault_e'(log.below(FAULT_RESET + 1)));
      end
`ifdef NGB_STREAM
      // The stream build has no read master: a write error or an abort in place of a read fault
      foreach (faults[i]) begin
        if (faults[i] inside {FAULT_READ_SLVERR, FAULT_READ_DECERR})
          faults[i] = fault_e'(faults[i] + FAULT_WRITE_SLVERR);
        if (faults[i] inside {FAULT_KERNEL_READ, FAULT_KERNEL_ABORT}) faults[i] = FAULT_ABORT;
      end
`endif
      for (int i = faults.size() - 1; i > 0; i--) begin
        int j = log.below(i + 1);
        fault_e swap = faults[i];
        faults[i] = faults[j];
        faults[j] = swap;
      end
      foreach (faults[round]) begin
        string what = $sformatf("round %0d %s", round, faults[round].name());
        ngb_job_t job = random_job(random_width(), random_height());
        job.kernel_base = kernel_base;
        build_frame(job.width, job.height, what);
        random_backpressure();
        case (faults[round])
          FAULT_ABORT: abort_job(job, what);
`ifndef NGB_STREAM
          FAULT_KERNEL_READ: kernel_error(job, what);
          FAULT_KERNEL_ABORT: kernel_abort(what);
`endif
          FAULT_CONFIG: config_error(job, what);
          FAULT_RESET: reset_job(job, what);
          default: error_job(job, faults[round], what);
        endcase
`ifdef NGB_STREAM
        // The sensor goes on with the rest of the frame, unless that holds a TUSER beat
        if (vif.tready) log.fail($sformatf("%s: TREADY high after the job ended", what));
        log.note($sformatf("%s: %0d beats left in the source", what, env.stream.beats.size()));
        foreach (env.stream.beats[i]) begin
          if (env.stream.beats[i].user) begin
            env.stream.clear();
            break;
          end
        end
        while (env.stream.beats.size() > 3000) void'(env.stream.beats.pop_back());
`endif
        // A clean job after the fault, half of them the same job again
        if (log.chance(50)) begin
          job = random_job(random_width(), random_height());
          job.kernel_base = kernel_base;
          build_frame(job.width, job.height, {what, ", clean job"});
        end
        random_backpressure();
        clean_job(job, {what, ", clean job"});
      end
    endtask

    //-------------------------------------------------------------------------
    // pass3_stalls and stream_pass3_stalls
    //-------------------------------------------------------------------------
    // Stall AW, W or B again and again while STATUS shows pass 3, until the job ends
    task automatic stall_pass3(ngb_job_t job, string what, output int unsigned end_cycle);
      int unsigned bound = 80_000 + 40 * job.width * job.height;
      int unsigned next_poll = 0;
      int unsigned next_stall = 0;
      int unsigned stalls = 0;
      int unsigned stalled_cycles = 0;
      bit [31:0] status;
      while (vif.irq !== 1'b1) begin
        if (log.cycle - job_start > bound) begin
          log.fail($sformatf("%s: no interrupt within %0d cycles", what, bound));
          break;
        end
        if (log.cycle >= next_poll) begin
          env.read(REG_STATUS, status);
          next_poll = log.cycle + 30;
          if (status[7:4] == PHASE_PASS3 && log.cycle >= next_stall) begin
            int unsigned length = log.between(20, 2500);
            long_stall(stall_e'(STALL_AW + log.below(3)), length);
            next_stall = log.cycle + log.between(100, 3000);
            stalls++;
            stalled_cycles += length;
          end
          continue;
        end
        @(negedge vif.clk);
        #READ_TIME;
      end
      end_cycle = log.cycle;
      env.writer.aw_stall_until = 0;
      env.writer.w_stall_until = 0;
      env.writer.b_stall_until = 0;
      log.note($sformatf(
               "%s: %0d stalls of %0d cycles in all placed in pass 3", what, stalls, stalled_cycles
               ));
      if (stalls == 0) log.fail($sformatf("%s: no stall placed in pass 3", what));
    endtask

    // Random jobs whose write channels stall during pass 3, bit exact
    task automatic test_pass3_stalls(int unsigned count);
      env.cycle_limit = 8_000_000;
      load_crop_prints();
      bring_up();
      for (int unsigned index = 0; index < count; index++) begin
        string what = $sformatf("job %0d", index);
        int unsigned end_cycle;
        int unsigned width = random_width();
        int unsigned height = random_height();
        ngb_job_t job;
        case (index)
          0: begin
            width  = 256;
            height = 64;
          end
          1: begin
            width  = 64;
            height = 400;
          end
          2: begin
            width  = 64;
            height = 64;
          end
          3: begin
            width  = 80;
            height = 80;
          end
          4: begin
            width  = 256;
            height = 400;
          end
          default: ;
        endcase
        job = random_job(width, height);
        build_frame(width, height, what);
        random_backpressure();
        prepare(job, what);
        env.write_job(job);
        start_job();
        stall_pass3(job, what, end_cycle);
        check_memory(job, what);
        check_idle(job, what, end_cycle);
      end
    endtask

    //-------------------------------------------------------------------------
    // random_seeds
    //-------------------------------------------------------------------------
    task automatic test_random_seeds();
      ngb_job_t job;
      int unsigned width;
      int unsigned height;
      int unsigned reset_cycles = log.between(4, 12);
      string names[$] = '{"loop_256x400"};
      load_sources(names);
      log.note($sformatf("reset held for %0d cycles", reset_cycles));
      bring_up(reset_cycles);
      log.note("print job on loop_256x400 with the print-test registers");
      job = env.default_job(256, 400);
      job.kernel_base = kernel_base;
      frame_case = sources[0];
      frame_text = "loop_256x400";
      env.backpressure(2);
      pressure_text = "level 2";
      clean_job(job, "print job");
      log.note("random crop of the same print with random registers");
      frame_case = new();
      width = random_width();
      height = random_height();
      job = random_job(width, height);
      frame_case.name = "crop";
      frame_case.width = width;
      frame_case.height = height;
      frame_text = {"base ", paint(width, 0, 0, width, height, 0)};
      random_backpressure();
      clean_job(job, "crop job");
    endtask
  endclass

endpackage
