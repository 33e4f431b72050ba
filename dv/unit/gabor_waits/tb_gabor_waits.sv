// Pass 3 coefficient load wait test

module tb_gabor_waits;
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
  import ngb_unit_pkg::*;

  localparam int SEED = 23;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int RANDOM_JOBS = 160;
  // The tree size does not change a cycle of the issue point, the pool or the loader
  localparam int PAIRS = 1;
  localparam int BLOCKS_WIDE_MAX = MAX_FRAME_WIDTH / BLOCK_SIZE;
  localparam int BLOCKS_HIGH_MAX = MAX_FRAME_HEIGHT / BLOCK_SIZE;
  localparam int KERNEL_CHOICES = 2 ** (ORIENT_BIN_WIDTH + FREQ_BIN_WIDTH);
  localparam int NO_SLACK = 1_000_000;
  // Half blocks taken within this many cycles of their files are counted as close
  localparam int CLOSE_SLACK = 8;
  // A tight map must bring some half block this close to a wait, or it missed its case
  localparam int TIGHT_LIMIT[2] = '{8, 20};

  // Window reads of the control job, which take the kernel SRAM port from the loader
  localparam int CONTROL_PERIOD = 64;
  localparam int CONTROL_READS = 48;

  typedef struct {
    string name;
    int    width;
    int    height;
    bit    quad;
    bit    control;
    bit    tight;
  } job_t;

  // Foreground plan waiting for its files
  typedef struct {
    logic [POOL_FILES-1:0] files;
    int                    kernels;
    int                    strip;
    int                    group;
    longint                ready;
  } pending_t;

  logic clk;
  logic rst_n;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  ngb_unit_tally tally = new("gabor_waits");
  ngb_unit_random random = new(SEED);

  // Control
  logic start;
  job_config_t job_config;
  logic busy;

  // Tile port
  logic tile_valid;
  tile_request_t tile_request;
  logic [TILE_LATENCY-1:0] tile_pipe_r;
  logic [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] tile_data;

  // Normalized words written back, not read here
  // verilator lint_off UNUSEDSIGNAL
  logic write_valid;
  logic [ROW_WIDTH-1:0] write_row;
  logic [COL_WORD_WIDTH-1:0] write_col_word;
  logic [FBUF_DATA_WIDTH-1:0] write_data;
  // verilator lint_on UNUSEDSIGNAL

  // Block map
  logic bmap_valid;
  bmap_request_t bmap_request;
  logic bmap_read_valid;
  logic [RECORD_WIDTH-1:0] bmap_read_data;
  logic [RECORD_WIDTH-1:0] records[MAX_BLOCKS];

  // Kernel bank
  logic next_valid;
  logic [KERNEL_INDEX_WIDTH-1:0] next_kernel;
  logic [TRANSFORM_WIDTH-1:0] next_transform;
  logic next_ready;
  logic next_loaded;
  logic advance;
  logic signed [COEF_COUNT-1:0][COEF_WIDTH-1:0] coefficients;
  logic assign_valid;
  kernel_tag_t assign_tag;
  logic assign_ready;
  logic [POOL_INDEX_WIDTH-1:0] assign_file;
  logic [POOL_FILES-1:0] release_files;
  logic [POOL_FILES-1:0] file_valid;
  logic [POOL_INDEX_WIDTH-1:0] read_file;
  logic read_odd;
  logic load_wait;
  logic window_valid;
  logic window_done;
  logic [APB_DATA_WIDTH-1:0] window_read_data;

  // Output bytes, whose values are not checked here
  logic pixel_valid;
  // verilator lint_off UNUSEDSIGNAL
  logic [PIXEL_WIDTH-1:0] pixel;
  logic pixel_foreground;
  logic [PIXEL_WIDTH-1:0] odd_pixel;
  logic tree_enable;
  logic norm_enable;
  // verilator lint_on UNUSEDSIGNAL
  logic credit_return;
  logic odd_valid;
  logic odd_credit_return;

  ngb_gabor #(
      .TREE_PAIRS(PAIRS)
  ) u_gabor (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_start              (start),
      .i_abort              (1'b0),
      .i_config             (job_config),
      .o_busy               (busy),
      .o_tile_valid         (tile_valid),
      .o_tile_request       (tile_request),
      .i_tile_valid         (tile_pipe_r[TILE_LATENCY-1]),
      .i_tile_data          (tile_data),
      .o_fbuf_write_valid   (write_valid),
      .o_fbuf_write_row     (write_row),
      .o_fbuf_write_col_word(write_col_word),
      .o_fbuf_write_data    (write_data),
      .o_bmap_valid         (bmap_valid),
      .o_bmap_request       (bmap_request),
      .i_bmap_grant         (bmap_valid),
      .i_bmap_read_valid    (bmap_read_valid),
      .i_bmap_read_data     (bmap_read_data),
      .o_next_valid         (next_valid),
      .o_next_kernel        (next_kernel),
      .o_next_transform     (next_transform),
      .i_next_ready         (next_ready),
      .i_next_loaded        (next_loaded),
      .o_advance            (advance),
      .i_coefficients       (coefficients),
      .o_assign_valid       (assign_valid),
      .o_assign_tag         (assign_tag),
      .i_assign_ready       (assign_ready),
      .i_assign_file        (assign_file),
      .o_release            (release_files),
      .i_file_valid         (file_valid),
      .o_read_file          (read_file),
      .o_read_odd           (read_odd),
      .o_load_wait          (load_wait),
      .o_pixel_valid        (pixel_valid),
      .o_pixel              (pixel),
      .o_pixel_foreground   (pixel_foreground),
      .i_credit_return      (credit_return),
      .o_odd_valid          (odd_valid),
      .o_odd_pixel          (odd_pixel),
      .i_odd_credit_return  (odd_credit_return),
      .o_tree_enable        (tree_enable),
      .o_norm_enable        (norm_enable)
  );

  // Run the real bank, so that the pool and the loader keep their own timing
  ngb_kbank u_kbank (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_start              (start),
      .i_abort              (1'b0),
      .i_blend              (job_config.blend),
      .i_quad               (job_config.quad),
      .i_load_valid         (1'b0),
      .i_load_address       ('0),
      .i_load_data          ('0),
      .i_window_valid       (window_valid),
      .i_window_write       (1'b0),
      .i_window_address     ('0),
      .i_window_write_data  ('0),
      .i_window_write_strobe('0),
      .o_window_done        (window_done),
      .o_window_read_data   (window_read_data),
      .i_next_valid         (next_valid),
      .i_next_kernel        (next_kernel),
      .i_next_transform     (next_transform),
      .o_next_ready         (next_ready),
      .o_next_loaded        (next_loaded),
      .i_advance            (advance),
      .i_assign_valid       (assign_valid),
      .i_assign_tag         (assign_tag),
      .o_assign_ready       (assign_ready),
      .o_assign_file        (assign_file),
      .i_release            (release_files),
      .o_file_valid         (file_valid),
      .i_read_file          (read_file),
      .i_read_odd           (read_odd),
      .o_coefficients       (coefficients)
  );

  // Answer tiles TILE_LATENCY cycles later with any data
  always @(posedge clk) begin
    if (!rst_n) begin
      tile_pipe_r <= '0;
    end else begin
      tile_pipe_r <= {tile_pipe_r[TILE_LATENCY-2:0], tile_valid};
    end
    for (int lane = 0; lane < FBUF_BANKS; lane++) begin
      tile_data[lane] <= {$urandom, $urandom};
    end
  end

  // Grant every block-map request and answer a read one cycle later
  always @(posedge clk) begin
    bmap_read_valid <= rst_n && bmap_valid && !bmap_request.write;
    bmap_read_data  <= records[bmap_request.address];
  end

  // Return the credits of every 8 bytes at once, so that write space never holds a strip
  int bytes_seen;
  int odd_bytes_seen;

  always @(posedge clk) begin
    credit_return     <= 1'b0;
    odd_credit_return <= 1'b0;
    if (!rst_n || start) begin
      bytes_seen     <= 0;
      odd_bytes_seen <= 0;
    end else begin
      if (pixel_valid) begin
        bytes_seen <= bytes_seen + 1;
        credit_return <= ((bytes_seen + 1) % CREDIT_RETURN_BYTES == 0);
      end
      if (odd_valid) begin
        odd_bytes_seen <= odd_bytes_seen + 1;
        odd_credit_return <= ((odd_bytes_seen + 1) % CREDIT_RETURN_BYTES == 0);
      end
    end
  end

  // Read the kernel window in most cycles of the control job. The window takes
  // the SRAM port ahead of the loader, so the loads slow down and the job must wait.
  logic   control_reads;
  longint cycle;

  always @(posedge clk) begin
    window_valid <= rst_n && control_reads && (int'(cycle % 64'(CONTROL_PERIOD)) < CONTROL_READS);
  end

  // Count cycles, load waits and stalls for write space
  int load_wait_cycles;
  int credit_stall_cycles;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && busy) begin
      load_wait_cycles <= load_wait_cycles + int'(load_wait);
      credit_stall_cycles <= credit_stall_cycles + int'(
          u_gabor.u_issue.state_r == u_gabor.u_issue.ISSUE_RUN && !u_gabor.u_issue.credits_ok);
    end
    if (start) begin
      load_wait_cycles    <= 0;
      credit_stall_cycles <= 0;
    end
  end

  // Follow each planned foreground half block from its push to its take. Its
  // slack is the number of cycles between the first cycle in which all its
  // files are valid and the cycle in which the issue point takes it. A half
  // block that the issue point waits for has a slack of 0.
  pending_t pending           [$];
  int       min_slack;
  int       min_slack_strip;
  int       min_slack_group;
  int       min_slack_kernels;
  int       foreground_groups;
  int       tight_groups;
  int       slack_errors;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      pending.delete();
    end else begin
      // Mark plans whose files are all valid
      foreach (pending[index]) begin
        if (pending[index].ready < 0 && (pending[index].files & ~file_valid) == '0) begin
          pending[index].ready = cycle;
        end
      end

      // Take a foreground plan at the issue point
      if (u_gabor.u_issue.o_group_take && u_gabor.u_issue.i_group.foreground) begin
        if (pending.size() == 0 || pending[0].ready < 0) begin
          slack_errors++;
          $display("  foreground half block taken before its files are valid at cycle %0d", cycle);
        end else begin
          int slack;
          slack = int'(cycle - pending[0].ready);
          foreground_groups++;
          if (slack < CLOSE_SLACK) tight_groups++;
          if (slack < min_slack) begin
            min_slack         = slack;
            min_slack_strip   = pending[0].strip;
            min_slack_group   = pending[0].group;
            min_slack_kernels = pending[0].kernels;
          end
        end
        if (pending.size() != 0) void'(pending.pop_front());
      end

      // Queue a foreground plan as the planner pushes it
      if (u_gabor.u_plan.push && u_gabor.u_plan.push_plan.foreground) begin
        pending_t entry;
        entry.files = '0;
        for (int kernel = 0; kernel < BLEND_KERNELS; kernel++) begin
          if (kernel < int'(u_gabor.u_plan.push_plan.kernels)) begin
            entry.files[u_gabor.u_plan.push_plan.files[kernel]] = 1'b1;
          end
        end
        entry.kernels = int'(u_gabor.u_plan.push_plan.kernels);
        entry.strip   = int'(u_gabor.u_plan.strip_r);
        entry.group   = int'(u_gabor.u_plan.group_r);
        entry.ready   = -1;
        pending.push_back(entry);
      end
    end
  end

  // Block map of the next job
  bit foreground_map[BLOCKS_HIGH_MAX][BLOCKS_WIDE_MAX];
  int kernel_map    [BLOCKS_HIGH_MAX][BLOCKS_WIDE_MAX];
  int next_choice;

  function automatic void clear_map();
    foreach (foreground_map[row, column]) begin
      foreground_map[row][column] = 1'b0;
      kernel_map[row][column] = 0;
    end
  endfunction

  // Give a block the next kernel of the sequence, so that nearby blocks differ
  function automatic void fresh_block(int row, int column);
    foreground_map[row][column] = 1'b1;
    kernel_map[row][column] = next_choice;
    next_choice = (next_choice + 1) % KERNEL_CHOICES;
  endfunction

  function automatic void same_block(int row, int column, int from_row, int from_column);
    foreground_map[row][column] = 1'b1;
    kernel_map[row][column] = kernel_map[from_row][from_column];
  endfunction

  // Write the records, bins taken from the kernel choice
  function automatic void write_records(job_t job);
    int blocks_wide;
    blocks_wide = job.width / BLOCK_SIZE;
    for (int index = 0; index < MAX_BLOCKS; index++) records[index] = '0;
    for (int row = 0; row < job.height / BLOCK_SIZE; row++) begin
      for (int column = 0; column < blocks_wide; column++) begin
        block_record_t record;
        record = '0;
        record.foreground = foreground_map[row][column];
        record.orientation = ORIENT_BIN_WIDTH'(kernel_map[row][column] >> FREQ_BIN_WIDTH);
        record.frequency = FREQ_BIN_WIDTH'(kernel_map[row][column]);
        record.mean = 8'd128;
        record.gain = 8'd64;
        records[row*blocks_wide+column] = RECORD_WIDTH'(record);
      end
    end
  endfunction

  // Two one-kernel half blocks, then a half block that needs two kernels not in the pool.
  // Even block rows run X X Y along each three columns, odd rows background, background, Z,
  // with every X, Y and Z its own kernel. In a frame 256 wide the pool has dropped Y and Z
  // since the previous strip took them. The offset moves the pattern along the row.
  function automatic void tight_map(job_t job, int offset);
    clear_map();
    for (int row = 0; row < job.height / BLOCK_SIZE; row++) begin
      for (int column = 0; column < job.width / BLOCK_SIZE; column++) begin
        int place;
        place = (column + offset) % 3;
        if (row % 2 == 0) begin
          if (place == 1 && column > 0 && foreground_map[row][column-1]) begin
            same_block(row, column, row, column - 1);
          end else begin
            fresh_block(row, column);
          end
        end else if (place == 2) begin
          fresh_block(row, column);
        end
      end
    end
  endfunction

  // A half block right after a background gap of the given number of blocks. From a gap
  // of two blocks on it needs three new kernels, its own, its vertical and its diagonal.
  function automatic void gap_map(job_t job, int gap_blocks);
    clear_map();
    for (int row = 0; row < job.height / BLOCK_SIZE; row++) begin
      for (int column = 0; column < job.width / BLOCK_SIZE; column++) begin
        int place;
        place = column % (gap_blocks + 2);
        if (row % 2 == 0) begin
          if (place == 0) fresh_block(row, column);
          if (place == gap_blocks + 1) fresh_block(row, column);
        end else if (place >= gap_blocks) begin
          fresh_block(row, column);
        end
      end
    end
  endfunction

  // Foreground patch of the given size at one corner, the rest background
  function automatic void corner_map(job_t job, int corner, int patch_rows, int patch_columns);
    int blocks_wide;
    int blocks_high;
    clear_map();
    blocks_wide = job.width / BLOCK_SIZE;
    blocks_high = job.height / BLOCK_SIZE;
    for (int row = 0; row < patch_rows; row++) begin
      for (int column = 0; column < patch_columns; column++) begin
        fresh_block(corner[1] ? blocks_high - 1 - row : row,
                    corner[0] ? blocks_wide - 1 - column : column);
      end
    end
  endfunction

  // Random foreground and kernels from a set of the given size
  function automatic void random_map(job_t job, int foreground_percent, int choices);
    clear_map();
    for (int row = 0; row < job.height / BLOCK_SIZE; row++) begin
      for (int column = 0; column < job.width / BLOCK_SIZE; column++) begin
        foreground_map[row][column] = (random.range(99, 0) < foreground_percent);
        kernel_map[row][column] = int'(random.range(choices - 1, 0) * (KERNEL_CHOICES / choices));
      end
    end
  endfunction

  // Run one blend job and judge its waits
  int mode_min_slack[2];
  int mode_foreground_groups[2];
  int mode_tight_groups[2];
  int jobs_run;

  task automatic run_job(job_t job);
    longint start_cycle;
    int     pass_cycles;
    int     watchdog;
    bit     ok;
    string  detail;
    write_records(job);
    job_config        = '0;
    job_config.blend  = 1'b1;
    job_config.quad   = job.quad;
    job_config.width  = SIZE_WIDTH'(job.width);
    job_config.height = SIZE_WIDTH'(job.height);
    min_slack         = NO_SLACK;
    min_slack_strip   = -1;
    min_slack_group   = -1;
    min_slack_kernels = 0;
    foreground_groups = 0;
    tight_groups      = 0;
    slack_errors      = 0;
    control_reads     = 1'b0;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    start_cycle = cycle;
    control_reads = job.control;
    watchdog = 0;
    do begin
      @(posedge clk);
      watchdog++;
    end while (busy && watchdog < WATCHDOG_CYCLES);
    control_reads = 1'b0;
    pass_cycles   = int'(cycle - start_cycle);
    repeat (4) @(posedge clk);
    jobs_run++;

    ok = (watchdog < WATCHDOG_CYCLES) && (slack_errors == 0) && (credit_stall_cycles == 0) &&
        (bytes_seen == job.width * job.height) &&
        (odd_bytes_seen == (job.quad ? job.width * job.height : 0));
    if (job.control) begin
      ok &= (load_wait_cycles > 0) && (min_slack == 0);
    end else begin
      if (job.tight) ok &= (min_slack <= TIGHT_LIMIT[job.quad]);
      ok &= (load_wait_cycles == 0) && (min_slack > 0);
      if (min_slack < mode_min_slack[job.quad]) mode_min_slack[job.quad] = min_slack;
      mode_foreground_groups[job.quad] += foreground_groups;
      mode_tight_groups[job.quad] += tight_groups;
    end
    detail = $sformatf(
        "%0d cycles, %0d load waits, %0d foreground half blocks, least slack %0d at strip %0d half block %0d with %0d kernels",
        pass_cycles,
        load_wait_cycles,
        foreground_groups,
        min_slack,
        min_slack_strip,
        min_slack_group,
        min_slack_kernels
    );
    tally.judge(job.name, ok, detail, $sformatf(
                "%s, %0d bytes, %0d odd bytes, %0d credit stalls, %0d slack errors",
                detail,
                bytes_seen,
                odd_bytes_seen,
                credit_stall_cycles,
                slack_errors
                ));
  endtask

  function automatic job_t make_job(string name, int width, int height, bit quad);
    job_t job;
    job.name    = $sformatf("%s_%0dx%0d%s", name, width, height, quad ? "_quad" : "");
    job.width   = width;
    job.height  = height;
    job.quad    = quad;
    job.control = 1'b0;
    job.tight   = 1'b0;
    return job;
  endfunction

  initial begin
    job_t job;
    start                  = 1'b0;
    control_reads          = 1'b0;
    cycle                  = 0;
    next_choice            = 0;
    job_config             = '0;
    mode_min_slack         = '{NO_SLACK, NO_SLACK};
    mode_foreground_groups = '{0, 0};
    mode_tight_groups      = '{0, 0};
    u_clock.reset(4);

    for (int quad_mode = 0; quad_mode < 2; quad_mode++) begin
      $display("blend mode, quad %s", quad_mode != 0 ? "set" : "clear");

      // Check that the monitors see a wait that window reads force
      job = make_job("control_window_reads", 96, 64, quad_mode != 0);
      job.control = 1'b1;
      clear_map();
      for (int row = 0; row < 4; row++)
      for (int column = 0; column < 6; column++) fresh_block(row, column);
      run_job(job);

      // Run the tightest case of the reasoning with the pattern at each offset
      for (int offset = 0; offset < 3; offset++) begin
        job = make_job($sformatf("tight_offset%0d", offset), 256, 96, quad_mode != 0);
        job.tight = 1'b1;
        tight_map(job, offset);
        run_job(job);
      end
      job = make_job("tight_offset0", 64, 64, quad_mode != 0);
      tight_map(job, 0);
      run_job(job);

      // Run three new kernels after gaps of one to three blocks
      for (int gap = 1; gap <= 3; gap++) begin
        job = make_job($sformatf("gap%0d", gap), 256, 64, quad_mode != 0);
        gap_map(job, gap);
        run_job(job);
      end

      // Run the first foreground half block of a job at each corner
      for (int corner = 0; corner < 4; corner++) begin
        job = make_job($sformatf("corner%0d", corner), 256, 64, quad_mode != 0);
        corner_map(job, corner, 2, 2);
        run_job(job);
      end
      job = make_job("full", 64, 64, quad_mode != 0);
      corner_map(job, 0, 4, 4);
      run_job(job);

      // Run random maps of random size, density and kernel set
      for (int index = 0; index < RANDOM_JOBS / 2; index++) begin
        int width;
        int height;
        int density;
        int choices;
        width = BLOCK_SIZE * int'(random.range(16, 4));
        height = BLOCK_SIZE * int'(random.range(8, 4));
        density = int'(random.range(100, 20));
        choices = 2 ** int'(random.range(7, 1));
        job = make_job(
            $sformatf(
                "random%0d_fg%0d_k%0d", index, density, choices
            ),
            width,
            height,
            quad_mode != 0
        );
        random_map(job, density, choices);
        run_job(job);
      end
    end

    $display(
        "least slack over %0d jobs: %0d cycles with quad clear (%0d of %0d half blocks below %0d), %0d with quad set (%0d of %0d below %0d)",
        jobs_run, mode_min_slack[0], mode_tight_groups[0], mode_foreground_groups[0], CLOSE_SLACK,
        mode_min_slack[1], mode_tight_groups[1], mode_foreground_groups[1], CLOSE_SLACK);
    tally.finish();
  end

  // Stop a hung run
  initial begin
    #(64'd10 * 64'd400_000_000);
    tally.abandon("simulation time limit");
  end

endmodule
