// Ningbo-GFB random blend-mode tests
package ngb_tb_random_blend_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_tb_random_pkg::*;

  // Rounds of random_blend
  typedef enum int {
    ROUND_CLEAN,
    ROUND_STALLS,
    ROUND_ABORT,
    ROUND_QUEUED,
    ROUND_RELOAD
  } round_e;

  // Neighbour pairs of foreground blocks, by how their kernels compare
  typedef enum int {
    PAIR_EQUAL,
    PAIR_TRANSFORM,
    PAIR_OTHER
  } pair_e;

  // Stripes or background of one block of a kernel-map frame
  typedef struct {
    bit  background;
    real angle;
    real period;
    real amplitude;
    real phase;
    int  level;
  } block_look_t;

  class ngb_random_blend_tests extends ngb_random_tests;
    localparam real PI = 3.14159265358979;
    // Cycles of a strip outside its column steps
    localparam int STRIP_OVERHEAD = 28;
    // Column steps of one half block over its strips, each taking 2K cycles
    localparam int HALF_BLOCK_STEPS = 32;
    // Orientation bins whose kernels share the canonical kernel and differ in transform
    localparam int TRANSFORM_PAIRS[6][2] = '{
        '{1, 15},
        '{3, 5},
        '{7, 9},
        '{11, 13},
        '{0, 8},
        '{4, 12}
    };
    // Reach map: size in blocks, gap rows, and the margins a gap keeps to survive the open
    localparam int REACH_MIN_COLUMNS = 11;
    localparam int REACH_MAX_COLUMNS = 16;
    localparam int REACH_MIN_ROWS = 7;
    localparam int REACH_MAX_ROWS = 10;
    localparam int REACH_GAP_ROWS = 3;
    localparam int REACH_MARGIN = 2;
    // Reach rounds a run may add after its drawn rounds
    localparam int REACH_ROUNDS = 3;

    byte unsigned test_kernels[KERNEL_BYTES];
    block_look_t looks[MAX_BLOCKS];
    bit mode_expected;
    bit pressure_frame;
    // Figures of the last prediction
    int unsigned half_blocks[5];
    int unsigned pairs[3];
    longint unsigned pass3_formula;
    // Totals over the blend jobs of the run
    int unsigned total_half_blocks[5];
    int unsigned total_pairs[3];
    int unsigned blend_done;
    int unsigned plain_done;
    int unsigned waiting_jobs;
    longint unsigned total_waits;
    string wait_list = "";
    int unsigned blend_aborted;
    int unsigned reloads;
    int unsigned reach_jobs;

    function new(virtual ngb_tb_if vif, ngb_env env);
      super.new(vif, env);
    endfunction

    //-------------------------------------------------------------------------
    // Kernel-map frames
    //-------------------------------------------------------------------------
    static function real period_of_bin(int unsigned frequency);
      return 5.625 + 1.25 * real'(frequency);
    endfunction

    // Stripes of a new block from the palettes of the frame
    function block_look_t new_look(int unsigned angle_bins[$], int unsigned frequency_bins[$],
                                   bit pressure);
      block_look_t look;
      int unsigned bin = angle_bins[log.below(angle_bins.size())];
      look.background = 1'b0;
      look.angle = 11.25 * real'(bin);
      look.period = period_of_bin(frequency_bins[log.below(frequency_bins.size())]);
      look.amplitude = 90.0;
      look.phase = 0.0;
      look.level = 128;
      if (pressure) return look;
      look.angle += real'(int'(log.below(7)) - 3);
      look.period += real'(int'(log.below(7)) - 3) / 10.0;
      look.amplitude = log.chance(75) ? real'(log.between(55, 100)) : real'(log.between(15, 35));
      look.phase = real'(log.below(628)) / 100.0;
      look.level = log.between(90, 170);
      return look;
    endfunction

    // Paint the blocks of looks into the frame, with uniform noise of up to noise levels
    function void paint_looks(int unsigned width, int unsigned height, int unsigned noise);
      int unsigned block_width = width / BLOCK_SIZE;
      int unsigned block_height = height / BLOCK_SIZE;
      for (int unsigned br = 0; br < block_height; br++) begin
        for (int unsigned bc = 0; bc < block_width; bc++) begin
          block_look_t look = looks[br*block_width+bc];
          real radians = look.angle * PI / 180.0;
          real along_x = $sin(radians);
          real along_y = -$cos(radians);
          for (int unsigned y = BLOCK_SIZE * br; y < BLOCK_SIZE * (br + 1); y++) begin
            for (int unsigned x = BLOCK_SIZE * bc; x < BLOCK_SIZE * (bc + 1); x++) begin
              real value = real'(look.level);
              if (!look.background)
                value += look.amplitude * $cos(
                    2.0 * PI * (real'(x) * along_x + real'(y) * along_y) / look.period + look.phase
                );
              if (noise > 0) value += real'(int'(log.below(2 * noise + 1)) - int'(noise));
              frame_case.frame[y*width+x] = clamp_pixel(value);
            end
          end
        end
      end
    endfunction

    // Frame of striped blocks from small palettes of orientation and frequency bins, so
    // neighbouring kernels are often equal, differ in transform only or differ, with
    // rectangles of flat background between them
    function void build_kernel_frame(int unsigned width, int unsigned height, string name,
                                     bit pressure);
      int unsigned block_width = width / BLOCK_SIZE;
      int unsigned block_height = height / BLOCK_SIZE;
      int unsigned angle_bins[$];
      int unsigned frequency_bins[$];
      int unsigned copy_percent;
      int unsigned noise = log.below(7);
      int unsigned gaps = log.chance(65) ? log.between(1, 3) : 0;
      string palette = "";
      frame_case.name   = name;
      frame_case.width  = width;
      frame_case.height = height;

      // Pick the palettes. A pressure frame has independent blocks at bins 0, 4, 8 and 12 of
      // every frequency and a wide gap or more, which makes the first foreground half block
      // after a gap need three new files.
      if (pressure) begin
        angle_bins = '{0, 4, 8, 12};
        for (int f = 0; f < 8; f++) frequency_bins.push_back(f);
        noise = 2;
        gaps  = log.between(1, 2);
      end else if (log.chance(50)) begin
        for (int i = log.between(1, 2); i > 0; i--) begin
          int unsigned pair = log.below(6);
          angle_bins.push_back(TRANSFORM_PAIRS[pair][0]);
          angle_bins.push_back(TRANSFORM_PAIRS[pair][1]);
        end
        for (int i = log.below(3); i > 0; i--) angle_bins.push_back(log.below(16));
      end else begin
        for (int i = log.between(4, 8); i > 0; i--) angle_bins.push_back(log.below(16));
      end
      if (!pressure)
        for (int i = log.between(1, 5); i > 0; i--) frequency_bins.push_back(log.below(8));
      case (pressure ? 4 : log.below(
          4
      ))
        4: copy_percent = 0;
        0: copy_percent = 10;
        1: copy_percent = 30;
        2: copy_percent = 60;
        default: copy_percent = 85;
      endcase
      foreach (angle_bins[i]) palette = {palette, $sformatf(" %0d", angle_bins[i])};
      palette = {palette, ", frequency bins"};
      foreach (frequency_bins[i]) palette = {palette, $sformatf(" %0d", frequency_bins[i])};

      // Choose each block, copying its left or upper neighbour now and then
      for (int unsigned br = 0; br < block_height; br++) begin
        for (int unsigned bc = 0; bc < block_width; bc++) begin
          int unsigned block = br * block_width + bc;
          bit from_left = bc > 0 && (br == 0 || log.chance(60));
          if ((bc > 0 || br > 0) && log.chance(copy_percent)) begin
            looks[block] = from_left ? looks[block-1] : looks[block-block_width];
            // Keep the orientation and change the frequency now and then
            if (log.chance(25))
              looks[block].period = period_of_bin(frequency_bins[log.below(frequency_bins.size())]);
          end else begin
            looks[block] = new_look(angle_bins, frequency_bins, pressure);
          end
        end
      end

      // Lay flat rectangles of background over the blocks. Most are 3 blocks or more on a
      // side, so they survive the close and open, and the first foreground half block after
      // one needs up to three new files at once.
      for (int unsigned i = 0; i < gaps; i++) begin
        bit wide = pressure || log.chance(75);
        int unsigned columns = wide ? log.between(3, 5) : log.between(1, 2);
        int unsigned rows = wide ? log.between(3, 5) : log.between(1, 2);
        int unsigned column = log.below(block_width);
        int unsigned row = log.below(block_height);
        int level = log.between(60, 220);
        // Keep foreground on both sides of a wide gap where the frame allows
        if (wide && block_width >= columns + 2) column = log.between(1, block_width - columns - 1);
        if (wide && block_height >= rows + 2) row = log.between(1, block_height - rows - 1);
        for (int unsigned br = row; br < row + rows && br < block_height; br++) begin
          for (int unsigned bc = column; bc < column + columns && bc < block_width; bc++) begin
            looks[br*block_width+bc].background = 1'b1;
            looks[br*block_width+bc].level = level;
          end
        end
      end

      paint_looks(width, height, noise);
      frame_text = $sformatf(
          "%s, orientation bins%s, %0d%% of blocks copied, %0d background rectangles, noise %0d",
          pressure ? "pressure kernel map" : "kernel map",
          palette,
          copy_percent,
          gaps,
          noise
      );
    endfunction


    // Reach map: a frame that gives kernels differing in transform only. Its left columns hold
    // bands of rows striped at 0 and 90 degrees with one period of frequency bin 0. Their
    // doubled-angle vectors are opposite, so the smoothing keeps bins 0 and 8, and two bands
    // meet as kernels that differ in transform only. The rest is a pressure map with one or
    // two gaps of 3 block rows, each with 2 foreground block rows above and below and 2
    // foreground block columns to its right. There the first half block after a gap often
    // needs three new coefficient files at once.
    function void build_reach_frame(int unsigned width, int unsigned height, string name);
      int unsigned block_width = width / BLOCK_SIZE;
      int unsigned block_height = height / BLOCK_SIZE;
      int unsigned band_columns = log.between(3, 4);
      int unsigned band_rows = log.between(1, 2);
      int unsigned first_band = log.below(2);
      real band_period = 5.3 + 0.1 * real'(log.below(7));
      int unsigned pressure_bins[$] = '{0, 4, 8, 12};
      int unsigned frequency_bins[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
      int unsigned gap_rows[$];
      int unsigned gap_columns[$];
      int unsigned gap_widths[$];
      string gap_text = "";
      frame_case.name   = name;
      frame_case.width  = width;
      frame_case.height = height;

      // Choose the bands and the pressure blocks
      for (int unsigned br = 0; br < block_height; br++) begin
        real band_phase = real'(log.below(628)) / 100.0;
        for (int unsigned bc = 0; bc < block_width; bc++) begin
          int unsigned block = br * block_width + bc;
          if (bc < band_columns) begin
            looks[block].background = 1'b0;
            looks[block].angle = (br / band_rows + first_band) % 2 == 1 ? 90.0 : 0.0;
            looks[block].period = band_period;
            looks[block].amplitude = 90.0;
            looks[block].phase = band_phase;
            looks[block].level = 128;
          end else begin
            looks[block] = new_look(pressure_bins, frequency_bins, 1'b1);
          end
        end
      end

      // Place up to two gaps apart from each other. A foreground strip one block wide between
      // a gap and the bands would not survive the open, so a gap touches the bands or keeps 2.
      for (int g = 0; g < 2; g++) begin
        int unsigned columns = log.between(4, 5);
        if (block_height < REACH_GAP_ROWS + 2 * REACH_MARGIN ||
            block_width < band_columns + columns + REACH_MARGIN)
          break;
        for (int attempt = 0; attempt < 30; attempt++) begin
          int unsigned row = log.between(
              REACH_MARGIN, block_height - REACH_GAP_ROWS - REACH_MARGIN
          );
          int unsigned column = log.between(band_columns, block_width - columns - REACH_MARGIN);
          bit apart = 1'b1;
          if (column == band_columns + 1) continue;
          foreach (gap_rows[i])
          if (row < gap_rows[i] + REACH_GAP_ROWS + REACH_MARGIN &&
              gap_rows[i] < row + REACH_GAP_ROWS + REACH_MARGIN &&
              column < gap_columns[i] + gap_widths[i] + REACH_MARGIN &&
              gap_columns[i] < column + columns + REACH_MARGIN)
            apart = 1'b0;
          if (!apart) continue;
          gap_rows.push_back(row);
          gap_columns.push_back(column);
          gap_widths.push_back(columns);
          gap_text = {
            gap_text, $sformatf(" %0dx%0d at block (%0d,%0d)", columns, REACH_GAP_ROWS, column, row)
          };
          for (int unsigned br = row; br < row + REACH_GAP_ROWS; br++) begin
            for (int unsigned bc = column; bc < column + columns; bc++) begin
              looks[br*block_width+bc].background = 1'b1;
              looks[br*block_width+bc].level = 128;
            end
          end
          break;
        end
      end

      paint_looks(width, height, 2);
      frame_text = $sformatf(
          "reach map, %0d band columns at 0 and 90 degrees in bands of %0d rows, period %0.1f, pressure blocks beside them, gaps%s, noise 2",
          band_columns,
          band_rows,
          band_period,
          gap_text
      );
    endfunction

    //-------------------------------------------------------------------------
    // What the model's map gives blend mode to do
    //-------------------------------------------------------------------------
    // Kernel of a block record as (canonical kernel, transform), background as -1
    static function int kernel_key(bit [31:0] record);
      int orientation = record[3:0];
      int frequency = record[6:4];
      if (!record[7]) return -1;
      if (orientation <= 4) return 8 * (8 * orientation + frequency);
      if (orientation <= 8) return 8 * (8 * (8 - orientation) + frequency) + 1;
      if (orientation <= 12) return 8 * (8 * (orientation - 8) + frequency) + 2;
      return 8 * (8 * (16 - orientation) + frequency) + 3;
    endfunction

    function int block_key(int row, int column, int block_width, int block_height, int own);
      int key;
      if (row < 0 || row >= block_height || column < 0 || column >= block_width) return own;
      key = kernel_key(env.board.records[row*block_width+column]);
      return key < 0 ? own : key;
    endfunction

    // Count the kernels of every half block, the neighbour pairs and the pass-3 formula
    function void map_figures(ngb_job_t job);
      int block_width = job.width / BLOCK_SIZE;
      int block_height = job.height / BLOCK_SIZE;
      half_blocks = '{default: 0};
      pairs = '{default: 0};
      pass3_formula = longint'(job.height / 2) * STRIP_OVERHEAD;
      for (int br = 0; br < block_height; br++) begin
        for (int bc = 0; bc < block_width; bc++) begin
          int own = kernel_key(env.board.records[br*block_width+bc]);
          // Compare with the right and lower neighbours
          for (int j = 0; j < 2; j++) begin
            int row = br + j;
            int column = bc + 1 - j;
            int other;
            if (own < 0 || row >= block_height || column >= block_width) continue;
            other = kernel_key(env.board.records[row*block_width+column]);
            if (other < 0) continue;
            if (other == own) pairs[PAIR_EQUAL]++;
            else if (other / 8 == own / 8) pairs[PAIR_TRANSFORM]++;
            else pairs[PAIR_OTHER]++;
          end
          // Count the distinct kernels of each half block
          for (int half = 0; half < 4; half++) begin
            int vertical = half < 2 ? br - 1 : br + 1;
            int horizontal = half % 2 == 0 ? bc - 1 : bc + 1;
            int keys[4];
            int unsigned count = 0;
            if (own < 0 || !job.blend) begin
              half_blocks[1]++;
              pass3_formula += 2 * HALF_BLOCK_STEPS;
              continue;
            end
            keys = '{
                own,
                block_key(br, horizontal, block_width, block_height, own),
                block_key(vertical, bc, block_width, block_height, own),
                block_key(vertical, horizontal, block_width, block_height, own)
            };
            for (int k = 0; k < 4; k++) begin
              bit seen = 1'b0;
              for (int i = 0; i < k; i++) if (keys[i] == keys[k]) seen = 1'b1;
              if (!seen) count++;
            end
            half_blocks[count]++;
            pass3_formula += 2 * HALF_BLOCK_STEPS * count;
          end
        end
      end
    endfunction

    function string map_text();
      return $sformatf(
          "half blocks with 1, 2, 3, 4 kernels: %0d, %0d, %0d, %0d; neighbour pairs equal %0d, transform only %0d, other kernel %0d",
          half_blocks[1],
          half_blocks[2],
          half_blocks[3],
          half_blocks[4],
          pairs[PAIR_EQUAL],
          pairs[PAIR_TRANSFORM],
          pairs[PAIR_OTHER]
      );
    endfunction

    //-------------------------------------------------------------------------
    // Jobs
    //-------------------------------------------------------------------------
    // Draw a size, often a narrow one where each strip start needs new files soon
    function void blend_size(int unsigned index, output int unsigned width,
                             output int unsigned height);
      int unsigned roll = log.below(100);
      if (roll < 35) width = 16 * log.between(4, 5);
      else if (roll < 85) width = 16 * log.between(6, 12);
      else width = 16 * log.between(13, 16);
      height = 16 * log.between(4, 10);
      if (width <= 80 && log.chance(40)) height = 16 * log.between(11, 25);
      case (index)
        1: begin
          width  = 256;
          height = 64;
        end
        3: begin
          width  = 64;
          height = 400;
        end
        default: ;
      endcase
    endfunction

    // Registers, frame and backpressure of a new job
    function ngb_job_t new_blend_job(int unsigned index, bit blend, string what);
      int unsigned width;
      int unsigned height;
      ngb_job_t job;
      blend_size(index, width, height);
      job = random_job(width, height);
      job.blend = blend;
`ifdef NGB_STREAM
      // The stream build ignores FRAME_BASE
      if (log.chance(50)) job.frame_base = log.next();
`endif
      new_frame(width, height, what);
      fit_thresholds(job);
      return job;
    endfunction

    // Whether the blend jobs done so far had a transform-only pair
    function bit reached();
      return total_pairs[PAIR_TRANSFORM] > 0;
    endfunction

    // A blend job on a new reach map
    function ngb_job_t new_reach_job(string what);
      int unsigned width = BLOCK_SIZE * log.between(REACH_MIN_COLUMNS, REACH_MAX_COLUMNS);
      int unsigned height = BLOCK_SIZE * log.between(REACH_MIN_ROWS, REACH_MAX_ROWS);
      ngb_job_t job = random_job(width, height);
      job.blend = 1'b1;
`ifdef NGB_STREAM
      if (log.chance(50)) job.frame_base = log.next();
`endif
      pressure_frame = 1'b1;
      build_reach_frame(width, height, what);
      random_backpressure();
      fit_thresholds(job);
      reach_jobs++;
      return job;
    endfunction

    // Keep the gaps of a pressure frame background and its stripes foreground
    function void fit_thresholds(ref ngb_job_t job);
      if (!pressure_frame) return;
      job.variance_threshold  = log.between(20, 400);
      job.coherence_threshold = log.between(0, 40);
    endfunction

    // A kernel-map frame mostly, else a print crop with patches, and new backpressure
    function void new_frame(int unsigned width, int unsigned height, string what);
      int unsigned roll = log.below(100);
      pressure_frame = roll < 40;
      if (pressure_frame) build_kernel_frame(width, height, what, 1'b1);
      else if (roll < 80) build_kernel_frame(width, height, what, 1'b0);
      else build_frame(width, height, what);
      random_backpressure();
    endfunction

    // Predict a job, print what it gives blend mode, arm the bus models
    function void prepare_blend(ngb_job_t job, string what);
      prepare(job, $sformatf("%s, %s mode", what, job.blend ? "blend" : "plain"));
      map_figures(job);
      log.note($sformatf("%s: %s", what, map_text()));
    endfunction

    // LOAD_WAITS counts pass-3 cycles only, so it reads 0 just after START
    task automatic check_waits_cleared(string what);
      env.expect_read(REG_LOAD_WAITS, 0, {what, ": LOAD_WAITS just after START"});
    endtask

    // Registers of a job that ended, with its pass-3 figures
    task automatic check_blend_registers(ngb_job_t job, string what, bit done);
      bit [31:0] pass3;
      bit [31:0] waits;
      env.read(REG_CYCLES + 4 * 6, pass3);
      env.read(REG_LOAD_WAITS, waits);
      env.expect_read(REG_MODE, 32'(mode_expected), {what, ": MODE after the job"});
      env.expect_read(REG_STATUS, STATUS_KVALID, {what, ": STATUS after the job"},
                      STATUS_BUSY | STATUS_KLOAD_BUSY | STATUS_KVALID | 32'hF0);
      if (!job.blend && waits != 0)
        log.fail($sformatf("%s: LOAD_WAITS %0d after a plain job", what, waits));
      if (waits > pass3)
        log.fail($sformatf("%s: LOAD_WAITS %0d over the pass-3 count %0d", what, waits, pass3));
      if (vif.irq !== 1'b0)
        log.fail($sformatf("%s: o_irq high after IRQ_STATUS was cleared", what));
      log.note($sformatf(
               "%s: %s pass 3 %0d cycles against %0d from the formula, LOAD_WAITS %0d",
               what,
               job.blend ? "blend" : "plain",
               pass3,
               pass3_formula,
               waits
               ));
      if (!done) return;
      if (job.blend) begin
        blend_done++;
        total_waits += waits;
        wait_list = {wait_list, $sformatf(" %0d", waits)};
        if (waits > 0) waiting_jobs++;
        foreach (half_blocks[k]) total_half_blocks[k] += half_blocks[k];
        foreach (pairs[p]) total_pairs[p] += pairs[p];
      end else begin
        plain_done++;
      end
    endtask

    // MODE after a job, from what wait_job wrote during it
    function void expect_mode_after(ngb_job_t job);
      if (!queued_written) mode_expected = job.blend;
      else if (queue_registers) mode_expected = queued_registers.blend;
      else mode_expected = 1'b0;
    endfunction

    // Start a prepared job and check that LOAD_WAITS was cleared
    task automatic start_blend(ngb_job_t job, string what, bit allow_polling);
      env.write_job(job);
      start_job(1'b1, allow_polling);
      check_waits_cleared(what);
    endtask

    // A job under random backpressure, long stalls, a Q-channel request and polling
    task automatic clean_blend(ngb_job_t job, string what);
      int unsigned end_cycle;
      int unsigned abort_cycle;
      prepare_blend(job, what);
      start_blend(job, what, 1'b1);
      wait_job(job, what, 0, 1'b0, end_cycle, abort_cycle);
      expect_mode_after(job);
      check_memory(job, what);
      check_idle(job, what, end_cycle);
      check_blend_registers(job, what, 1'b1);
    endtask

    // A job whose write channels stall again and again in pass 3
    task automatic stalled_blend(ngb_job_t job, string what);
      int unsigned end_cycle;
      prepare_blend(job, what);
      start_blend(job, what, 1'b0);
      stall_pass3(job, what, end_cycle);
      mode_expected = job.blend;
      check_memory(job, what);
      check_idle(job, what, end_cycle);
      check_blend_registers(job, what, 1'b1);
    endtask

    // Poll STATUS until pass 3, checking its fields on the way
    task automatic wait_pass3(ngb_job_t job, string what, output bit reached);
      bit [31:0] status;
      bit [3:0] last_phase = PHASE_CHECK;
      int unsigned bound = 60_000 + 20 * job.width * job.height;
      reached = 1'b0;
      while (log.cycle - job_start <= bound && vif.irq !== 1'b1) begin
        env.read(REG_STATUS, status);
        if (!status[0] || status[1] || !status[2] || status[7:4] < last_phase ||
            status[7:4] > PHASE_DRAIN) begin
          log.fail($sformatf("%s: STATUS 0x%0h after phase %0d", what, status, last_phase));
          return;
        end
        last_phase = status[7:4];
        if (status[7:4] == PHASE_PASS3) begin
          reached = 1'b1;
          return;
        end
        if (status[7:4] > PHASE_PASS3) return;
        env.wait_cycles(log.between(4, 24));
      end
    endtask

    // ABORT at a random point of a blended pass 3, early ones while the first files load
    task automatic abort_blend(ngb_job_t job, string what);
      int unsigned delay;
      int unsigned burst_delay = 0;
      int unsigned start;
      int unsigned abort_cycle;
      int unsigned end_cycle;
      bit reached;
      bit [31:0] status;
      bit after_write = log.chance(30);
      job.blend = 1'b1;
      prepare_blend(job, what);
      if (log.chance(30)) delay = log.below(60);
      else delay = log.below(int'(pass3_formula));
      if (after_write) begin
        burst_delay = log.below(4);
        log.note($sformatf(
                 "%s: ABORT %0d cycles after the first write burst %0d cycles into pass 3",
                 what,
                 burst_delay,
                 delay
                 ));
      end else begin
        log.note($sformatf("%s: ABORT %0d cycles into pass 3", what, delay));
      end
      start_blend(job, what, 1'b0);
      wait_pass3(job, what, reached);
      if (!reached) log.fail($sformatf("%s: pass 3 not seen in STATUS", what));
      start = log.cycle;
      while (log.cycle - start < delay && vif.irq !== 1'b1) env.wait_cycles(1);
      // Meet the write bursts in flight now and then
      if (after_write) begin
        int unsigned bursts = env.writer.aw_count;
        start = log.cycle;
        while (env.writer.aw_count == bursts && log.cycle - start < 50000 && vif.irq !== 1'b1)
        env.wait_cycles(1);
        start = log.cycle;
        while (log.cycle - start < burst_delay && vif.irq !== 1'b1) env.wait_cycles(1);
      end
      log.note($sformatf(
               "%s: ABORT now, %0d write bursts in flight, %0d bytes written",
               what,
               env.writer.outstanding,
               env.writer.written_bytes()
               ));
      env.write(REG_CTRL, CMD_ABORT);
      abort_cycle = log.cycle;
      // Allow 4 cycles from the accepting edge for the abort to reach the masters
      env.writer.stop_cycle = log.cycle + 4;
      env.reader.stop_cycle = log.cycle + 4;
      env.wait_irq(env.job_bound(job), what);
      end_cycle = log.cycle;
      env.read(REG_IRQ_STATUS, status);
      env.write(REG_IRQ_STATUS, status);
      if (status == IRQ_DONE) begin
        log.note($sformatf("%s: the job ended at cycle %0d, before the abort", what, end_cycle));
        if (end_cycle > abort_cycle + 2)
          log.fail($sformatf(
                   "%s: DONE %0d cycles after the ABORT write", what, end_cycle - abort_cycle));
        env.check_done(job, what);
      end else if (status == IRQ_ABORTED) begin
        env.check_partial(job, what);
        blend_aborted++;
        log.note($sformatf(
                 "%s: aborted, %0d bytes written, interrupt %0d cycles after the ABORT write",
                 what,
                 env.writer.written_bytes(),
                 log.cycle - abort_cycle
                 ));
      end else begin
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected ABORTED or DONE", what, status));
      end
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE after the abort"});
      env.expect_read(REG_ERR_ADDR, 0, {what, ": ERR_ADDR after the abort"});
      mode_expected = 1'b1;
      check_blend_registers(job, what, 1'b0);
    endtask

    // This job writes the next one's registers while it runs, the next starts at once
    task automatic queued_blend(ngb_job_t job, ref ngb_job_t next, input string what,
                                input string next_what);
      int unsigned end_cycle;
      int unsigned abort_cycle;
      int unsigned first_start;
      bit [31:0] count;
      prepare_blend(job, what);
      start_blend(job, what, 1'b1);
      first_start = job_start;
      // Draw the next frame now, this job's frame is already in memory or in the source
      new_frame(next.width, next.height, next_what);
      fit_thresholds(next);
      queue_registers  = 1'b1;
      queued_registers = next;
      wait_job(job, what, 0, 1'b0, end_cycle, abort_cycle);
      check_memory(job, what);
      if (!queued_written) env.write_job(next);
      queue_registers = 1'b0;

      // Start the next job right after the interrupt
      log.note($sformatf(
               "%s: %s mode after %s mode, started at once",
               next_what,
               next.blend ? "blend" : "plain",
               job.blend ? "blend" : "plain"
               ));
      prepare_blend(next, next_what);
      start_job(1'b0);
      log.note(
          $sformatf(
          "%s: started %0d cycles after the interrupt of %s", next_what, log.cycle - end_cycle, what
          ));
      check_waits_cleared(next_what);
      env.read(REG_CYCLES, count);
      if (count > 30)
        log.fail($sformatf("%s: job counter %0d right after START, not cleared", next_what, count));
      env.expect_irq_status(IRQ_DONE, {what, ", read during the next job"});
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
      log.note($sformatf("%s: done in %0d cycles", what, end_cycle - first_start));

      // Finish the next job as a clean one
      wait_job(next, next_what, 0, 1'b0, end_cycle, abort_cycle);
      expect_mode_after(next);
      check_memory(next, next_what);
      check_idle(next, next_what, end_cycle);
      check_blend_registers(next, next_what, 1'b1);
    endtask

    //-------------------------------------------------------------------------
    // Kernel banks
    //-------------------------------------------------------------------------
    // Draw a bank from the test kernels, most kept or negated, some random, extreme or tiny
    function void blend_bank(string what);
      int unsigned kinds[5] = '{0, 0, 0, 0, 0};
      env.board.kernels = test_kernels;
      for (int q = 0; q < KERNEL_COUNT; q++) begin
        int unsigned roll = log.below(100);
        int unsigned kind = roll < 45 ? 0 : roll < 70 ? 1 : roll < 80 ? 2 : roll < 88 ? 3 : 4;
        kinds[kind]++;
        mix_kernel(q, kind);
      end
      log.note($sformatf(
               "%s: kernel bank of %0d kept, %0d negated, %0d random, %0d extreme, %0d tiny kernels",
               what,
               kinds[0],
               kinds[1],
               kinds[2],
               kinds[3],
               kinds[4]
               ));
    endfunction

    // Write a new bank to the kernel SRAM between jobs, from a new base in the memory build
    task automatic reload_bank(string what);
      ngb_job_t load;
      blend_bank(what);
`ifndef NGB_STREAM
      kernel_base = 32'h0020_0000 + 32'h1000 * log.below(64) + 8 * log.between(1, 511);
      log.note($sformatf("%s: KLOAD from 0x%08h", what, kernel_base));
`else
      log.note($sformatf("%s: kernel window written", what));
`endif
      load.kernel_base = kernel_base;
      env.load_kernels(load, env.board.kernels);
      reloads++;
    endtask

    //-------------------------------------------------------------------------
    // random_blend and random_blend_stream
    //-------------------------------------------------------------------------
    // Check that the run reached what it is for
    function void check_reach();
      log.note($sformatf(
               "random blend: %0d blend and %0d plain jobs done, %0d blend jobs aborted in pass 3, %0d kernel reloads",
               blend_done,
               plain_done,
               blend_aborted,
               reloads
               ));
      log.note($sformatf(
               "random blend: half blocks with 1, 2, 3, 4 kernels %0d, %0d, %0d, %0d; neighbour pairs equal %0d, transform only %0d, other kernel %0d",
               total_half_blocks[1],
               total_half_blocks[2],
               total_half_blocks[3],
               total_half_blocks[4],
               total_pairs[PAIR_EQUAL],
               total_pairs[PAIR_TRANSFORM],
               total_pairs[PAIR_OTHER]
               ));
      log.note($sformatf(
               "random blend: %0d of %0d blend jobs with LOAD_WAITS above 0, %0d cycles in all, %0d jobs on a reach map",
               waiting_jobs,
               blend_done,
               total_waits,
               reach_jobs
               ));
      log.note($sformatf("random blend: LOAD_WAITS of the blend jobs done:%s", wait_list));
      for (int k = 1; k <= 4; k++)
      if (total_half_blocks[k] == 0)
        log.fail($sformatf("random blend: no blend job had a half block with %0d kernels", k));
      foreach (total_pairs[p])
      if (total_pairs[p] == 0)
        log.fail($sformatf("random blend: no neighbour pair of kind %s", pair_e'(p)));
      if (plain_done == 0) log.fail("random blend: no plain job done");
      if (blend_aborted == 0) log.fail("random blend: no blend job aborted in pass 3");
    endfunction

    task automatic test_random_blend(int unsigned count);
      string names[$] = '{
          "loop_256x400",
          "whorl_256x400",
          "delta_256x400",
          "mixed_256x400",
          "partial_256x400"
      };
      round_e rounds[$];
      bit modes[$];
      ngb_job_t job;
      env.cycle_limit = 6_000_000;
      load_sources(names);
      test_kernels = env.board.kernels;
      bring_up();
      reload_bank("bank 0");

      // Every round once, the rest drawn, in a random order
      for (int i = 0; i < count; i++) begin
        int unsigned roll = log.below(100);
        if (i <= ROUND_RELOAD) rounds.push_back(round_e'(i));
        else if (roll < 30) rounds.push_back(ROUND_CLEAN);
        else if (roll < 50) rounds.push_back(ROUND_STALLS);
        else if (roll < 75) rounds.push_back(ROUND_ABORT);
        else if (roll < 90) rounds.push_back(ROUND_QUEUED);
        else rounds.push_back(ROUND_RELOAD);
        modes.push_back(log.chance(70));
      end
      for (int i = rounds.size() - 1; i > 0; i--) begin
        int j = log.below(i + 1);
        round_e swap = rounds[i];
        rounds[i] = rounds[j];
        rounds[j] = swap;
      end
      modes[0] = 1'b1;

      foreach (rounds[index]) begin
        string what = $sformatf("round %0d %s", index, rounds[index].name());
        case (rounds[index])
          ROUND_STALLS: begin
            job = new_blend_job(index, modes[index], what);
            stalled_blend(job, what);
          end
          ROUND_ABORT: begin
            job = new_blend_job(index, 1'b1, what);
            abort_blend(job, what);
            // A clean job after the abort, half of them the same job again
            if (log.chance(50)) job = new_blend_job(index, modes[index], {what, ", clean job"});
            else random_backpressure();
            clean_blend(job, {what, ", clean job"});
          end
          ROUND_QUEUED: begin
            ngb_job_t next;
            job = new_blend_job(index, modes[index], what);
            next = random_job(job.width, job.height);
            next.blend = !job.blend;
            queued_blend(job, next, what, {what, ", next job"});
            job = next;
          end
          ROUND_RELOAD: begin
            reload_bank(what);
            // The same frame and registers again half the time, so the first kernel is the same
            if (index > 0 && log.chance(50)) begin
              place_regions(job);
              job.kernel_base = kernel_base;
              job.blend = 1'b1;
              random_backpressure();
              log.note($sformatf("%s: the last job again in blend mode, new kernels", what));
            end else begin
              job = new_blend_job(index, modes[index], what);
            end
            clean_blend(job, what);
          end
          default: begin
            job = new_blend_job(index, modes[index], what);
            clean_blend(job, what);
          end
        endcase
        log.note($sformatf("%s: finished, %0d errors so far", what, log.errors));
      end

      // Add clean blend jobs on reach maps until the run has a transform-only pair
      for (int i = 0; i < REACH_ROUNDS && !reached(); i++) begin
        string what = $sformatf("reach round %0d", i);
        job = new_reach_job(what);
        clean_blend(job, what);
        log.note($sformatf("%s: finished, %0d errors so far", what, log.errors));
      end
      check_reach();
    endtask
  endclass

endpackage
