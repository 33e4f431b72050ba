// Kernel bank test

module tb_kbank;
  import ngb_pkg::*;
  import ngb_unit_pkg::*;

  import "DPI-C" function void ref_set_kernel_lane(
    input int word,
    input int lane,
    input int value
  );
  import "DPI-C" function int ref_get_kernel_lane(
    input int word,
    input int lane
  );
  import "DPI-C" function int ref_coefficient(
    input int q,
    input int t,
    input int i
  );

  localparam int SEED = 1;
  localparam int KERNEL_LANES = KSRAM_DATA_WIDTH / APB_DATA_WIDTH;
  localparam int TRANSFORMS = 2 ** TRANSFORM_WIDTH;
  localparam int LOAD_LIMIT = 32;
  localparam int WINDOW_ACCESSES = 2000;
  localparam int WATCHDOG_CYCLES = 100;
  localparam int COUNT_LIMIT = 7;
  localparam int SETTLE = 1;
  localparam int SIGN_TRANSFORMS = 4;
  localparam int QUAD_LOAD_WORDS = 2 * KERNEL_WORDS;
  localparam int WINDOW_EDGES[4] = '{
      0,
      KERNEL_SET_WORDS * KERNEL_LANES - 1,
      ODD_FIRST_WORD * KERNEL_LANES,
      KSRAM_DEPTH * KERNEL_LANES - 1
  };
  // Cycles from the accepting edge to loaded, as the design notes give them
  localparam int PLAIN_LOAD_CYCLES = 11;
  localparam int QUAD_LOAD_CYCLES = PLAIN_LOAD_CYCLES + KERNEL_WORDS;
  localparam int BLEND_LOAD_CYCLES = 11;
  localparam int BLEND_QUAD_LOAD_CYCLES = BLEND_LOAD_CYCLES + KERNEL_WORDS;
  localparam int ODD_MAX = 2 ** (COEF_WIDTH - 1) - 1;
  localparam int COEF_LOWEST = -(2 ** (COEF_WIDTH - 1));
  localparam int EXTREME_KERNELS[3] = '{5, 26, 39};

  logic clk;
  logic rst_n;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  logic start;
  logic load_valid;
  logic [KSRAM_ADDR_WIDTH-1:0] load_address;
  logic [KSRAM_DATA_WIDTH-1:0] load_data;
  logic window_valid;
  logic window_write;
  logic [WINDOW_WORD_WIDTH-1:0] window_address;
  logic [APB_DATA_WIDTH-1:0] window_write_data;
  logic [3:0] window_write_strobe;
  logic window_done;
  logic [APB_DATA_WIDTH-1:0] window_read_data;
  logic next_valid;
  logic [KERNEL_INDEX_WIDTH-1:0] next_kernel;
  logic [TRANSFORM_WIDTH-1:0] next_transform;
  logic next_ready;
  logic next_loaded;
  logic advance;
  logic signed [COEF_COUNT-1:0][COEF_WIDTH-1:0] coefficients;
  logic abort;
  logic blend;
  logic quad;
  logic read_odd;
  logic assign_valid;
  kernel_tag_t assign_tag;
  logic assign_ready;
  logic [POOL_INDEX_WIDTH-1:0] assign_file;
  logic [POOL_FILES-1:0] release_files;
  logic [POOL_FILES-1:0] file_valid;
  logic [POOL_INDEX_WIDTH-1:0] read_file;

  ngb_kbank u_kbank (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_start              (start),
      .i_abort              (abort),
      .i_blend              (blend),
      .i_quad               (quad),
      .i_load_valid         (load_valid),
      .i_load_address       (load_address),
      .i_load_data          (load_data),
      .i_window_valid       (window_valid),
      .i_window_write       (window_write),
      .i_window_address     (window_address),
      .i_window_write_data  (window_write_data),
      .i_window_write_strobe(window_write_strobe),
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

  // Count kernel SRAM reads
  int unsigned ram_reads;

  always @(posedge clk) begin
    if (u_kbank.ram_enable && !u_kbank.ram_write) begin
      ram_reads <= ram_reads + 1;
    end
  end

  ngb_unit_tally tally = new("kbank");

  task automatic check(input bit ok, input string what);
    tally.judge(what, ok);
  endtask

  // Odd kernel words, words 400 to 799 of the kernel SRAM
  logic [APB_DATA_WIDTH-1:0] odd_lanes[KERNEL_SET_WORDS][KERNEL_LANES];

  function automatic void set_lane(input int word, input int lane, input logic [31:0] value);
    if (word < ODD_FIRST_WORD) begin
      ref_set_kernel_lane(word, lane, int'(value));
    end else begin
      odd_lanes[word-ODD_FIRST_WORD][lane] = value;
    end
  endfunction

  function automatic logic [31:0] get_lane(input int word, input int lane);
    if (word < ODD_FIRST_WORD) begin
      return ref_get_kernel_lane(word, lane);
    end
    return odd_lanes[word-ODD_FIRST_WORD][lane];
  endfunction

  // Odd coefficient s of kernel q as stored
  function automatic int odd_stored(input int q, input int s);
    logic [KSRAM_DATA_WIDTH-1:0] word;
    logic signed [COEF_WIDTH-1:0] field;
    for (int lane = 0; lane < KERNEL_LANES; lane++) begin
      word[32*lane+:32] = odd_lanes[KERNEL_WORDS*q+s/COEFS_PER_WORD][lane];
    end
    field = word[COEF_WIDTH*(s%COEFS_PER_WORD)+:COEF_WIDTH];
    return int'(field);
  endfunction

  // Odd canonical coefficient s of kernel q, a stored -512 read as -511
  function automatic int odd_canonical(input int q, input int s);
    int stored;
    stored = odd_stored(q, s);
    return (stored == COEF_LOWEST) ? -ODD_MAX : stored;
  endfunction

  // Canonical index s of file coefficient i under transform t
  function automatic int odd_source(input int t, input int i);
    int dr;
    int dc;
    int sr;
    int sc;
    dr = i / KERNEL_TAPS - KERNEL_TAPS / 2;
    dc = i % KERNEL_TAPS - KERNEL_TAPS / 2;
    case (t)
      0: begin
        sr = dr;
        sc = dc;
      end
      1: begin
        sr = dc;
        sc = dr;
      end
      2: begin
        sr = dc;
        sc = -dr;
      end
      default: begin
        sr = -dr;
        sc = dc;
      end
    endcase
    return KERNEL_TAPS * (sr + KERNEL_TAPS / 2) + (sc + KERNEL_TAPS / 2);
  endfunction

  // Whether the specification negates file coefficient i under transform t, through the
  // mirror or the bin sign
  function automatic bit odd_negated(input int t, input int i);
    return (odd_source(t, i) > COEF_COUNT - 1) ^ (t == 1 || t == 2);
  endfunction

  // Stored odd coefficient that file coefficient i reads under transform t
  function automatic int odd_stored_source(input int q, input int t, input int i);
    int s;
    s = odd_source(t, i);
    return odd_stored(q, (s > COEF_COUNT - 1) ? 2 * (COEF_COUNT - 1) - s : s);
  endfunction

  // Odd coefficient i of the file for kernel q under transform t, by the rule of the
  // specification: sigma(t) C(s) with C negated through the mirror and 0 at the centre
  function automatic int odd_reference(input int q, input int t, input int i);
    int s;
    int c;
    s = odd_source(t, i);
    if (s < COEF_COUNT - 1) c = odd_canonical(q, s);
    else if (s == COEF_COUNT - 1) c = 0;
    else c = -odd_canonical(q, 2 * (COEF_COUNT - 1) - s);
    return (t == 1 || t == 2) ? -c : c;
  endfunction

  // Compare the shown coefficients with the even or odd half of the reference, exactly
  function automatic int half_errors(input int q, input int t, input bit odd, input bit verbose);
    int                                      errors;
    int                                      expected;
    logic        [COEF_COUNT*COEF_WIDTH-1:0] flat;
    logic signed [           COEF_WIDTH-1:0] value;
    errors = 0;
    flat   = coefficients;
    for (int index = 0; index < COEF_COUNT; index++) begin
      value = flat[COEF_WIDTH*index+:COEF_WIDTH];
      if (!odd) expected = ref_coefficient(q, t, index);
      else expected = (index < ODD_COEF_COUNT) ? odd_reference(q, t, index) : 0;
      if (int'(value) != expected) begin
        errors++;
        if (verbose && errors <= 3) begin
          $display("  %skernel %0d transform %0d coefficient %0d seen %0d expected %0d",
                   odd ? "odd " : "", q, t, index, value, expected);
        end
      end
    end
    return errors;
  endfunction

  // Compare the shown odd half with the reference
  function automatic int odd_errors(input int q, input int t, input bit verbose = 1'b1);
    return half_errors(q, t, 1'b1, verbose);
  endfunction

  // Write one word through the load port
  // Inputs change at the falling edge, outputs are sampled there too
  task automatic load_word(input int word, input logic [KSRAM_DATA_WIDTH-1:0] data);
    @(negedge clk);
    load_valid   = 1'b1;
    load_address = KSRAM_ADDR_WIDTH'(word);
    load_data    = data;
    @(negedge clk);
    load_valid = 1'b0;
    for (int lane = 0; lane < KERNEL_LANES; lane++) begin
      set_lane(word, lane, data[32*lane+:32]);
    end
  endtask

  task automatic load_random_kernels();
    for (int word = 0; word < KSRAM_DEPTH; word++) begin
      logic [KSRAM_DATA_WIDTH-1:0] data;
      for (int lane = 0; lane < KERNEL_LANES; lane++) begin
        data[32*lane+:32] = $urandom;
      end
      load_word(word, data);
    end
  endtask

  // Compare the active file with the reference
  function automatic int file_errors(input int q, input int t, input bit verbose = 1'b1);
    return half_errors(q, t, 1'b0, verbose);
  endfunction

  // Request a kernel, wait for loaded, advance; returns cycles to loaded
  task automatic select_kernel(input int q, input int t, output int cycles,
                               output int unsigned reads);
    int unsigned reads_before;
    logic [COEF_COUNT-1:0][COEF_WIDTH-1:0] coefficients_before;
    @(negedge clk);
    next_valid     = 1'b1;
    next_kernel    = KERNEL_INDEX_WIDTH'(q);
    next_transform = TRANSFORM_WIDTH'(t);
    while (!next_ready) @(negedge clk);
    reads_before = ram_reads;
    @(negedge clk);
    next_valid = 1'b0;
    cycles = 0;
    coefficients_before = coefficients;
    while (!next_loaded && cycles < WATCHDOG_CYCLES) begin
      @(negedge clk);
      cycles++;
      if (coefficients != coefficients_before) begin
        tally.judge("load", 1'b0, "", "active file changed during a load");
      end
    end
    repeat ($urandom_range(3)) @(negedge clk);
    advance = 1'b1;
    if (coefficients != coefficients_before) begin
      tally.judge("advance", 1'b0, "", "active file changed before the advance cycle ended");
    end
    @(negedge clk);
    advance = 1'b0;
    reads   = ram_reads - reads_before;
  endtask

  // Start a job in plain or blend mode, with or without the odd halves
  task automatic start_job(input bit mode, input bit quad_mode = 1'b0);
    @(negedge clk);
    blend = mode;
    quad  = quad_mode;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  // Assign a tag as the filter does; returns the file and the cycles it waited
  task automatic assign_kernel(input int q, input int t, output int file, output int waited);
    @(negedge clk);
    assign_valid = 1'b1;
    assign_tag   = '{kernel: KERNEL_INDEX_WIDTH'(q), transform: TRANSFORM_WIDTH'(t)};
    waited       = 0;
    #SETTLE;
    while (!assign_ready && waited < WATCHDOG_CYCLES) begin
      @(negedge clk);
      #SETTLE;
      waited++;
    end
    file = int'(assign_file);
    @(negedge clk);
    assign_valid = 1'b0;
  endtask

  // Wait for a file's load to complete; returns the cycles waited
  task automatic wait_file(input int file, output int waited);
    waited = 0;
    while (!file_valid[file] && waited < WATCHDOG_CYCLES) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // Assign a tag and wait until its file is valid
  task automatic assign_loaded(input int q, input int t, output int file);
    int waited;
    assign_kernel(q, t, file, waited);
    wait_file(file, waited);
  endtask

  // Assign a new tag at once and count the cycles until its file is valid
  task automatic assign_timed(input int q, input int t, output int file, output int cycles);
    int waited;
    assign_kernel(q, t, file, waited);
    wait_file(file, cycles);
    cycles += waited;
  endtask

  // Show the odd, then the even half of the file named one cycle ahead, and check that
  // neither shows in the cycle it is named
  task automatic odd_check(input int file, input int q, input int t, output int errors,
                           output bit early);
    @(negedge clk);
    read_file = POOL_INDEX_WIDTH'(file);
    read_odd  = 1'b1;
    #SETTLE;
    early = odd_errors(q, t, 1'b0) == 0;
    @(negedge clk);
    errors   = odd_errors(q, t);
    read_odd = 1'b0;
    #SETTLE;
    if (file_errors(q, t, 1'b0) == 0) early = 1'b1;
    @(negedge clk);
    errors += file_errors(q, t);
  endtask

  // Take one off the count of a file
  task automatic release_file(input int file);
    @(negedge clk);
    release_files = POOL_FILES'(1) << file;
    @(negedge clk);
    release_files = '0;
  endtask

  // Select a file and compare its coefficients one cycle later
  task automatic read_errors(input int file, input int q, input int t, output int errors);
    @(negedge clk);
    read_file = POOL_INDEX_WIDTH'(file);
    @(negedge clk);
    errors = file_errors(q, t);
  endtask

  // Whether the coming edge writes a half of a file
  function automatic bit half_write(input int file, input bit odd);
    return odd ? u_kbank.file_write_odd[file] : u_kbank.file_write_even[file];
  endfunction

  function automatic int file_count(input int file);
    return int'(u_kbank.file_count_r[file]);
  endfunction

  // Window access, returns read data
  task automatic window_access(input bit write, input int address, input logic [31:0] data,
                               input logic [3:0] strobe, output logic [31:0] read_data,
                               output int latency);
    @(negedge clk);
    window_valid        = 1'b1;
    window_write        = write;
    window_address      = WINDOW_WORD_WIDTH'(address);
    window_write_data   = data;
    window_write_strobe = strobe;
    @(negedge clk);
    window_valid = 1'b0;
    latency = 1;
    while (!window_done && latency < WATCHDOG_CYCLES) begin
      @(negedge clk);
      latency++;
    end
    read_data = window_read_data;
  endtask

  initial begin
    int cycles;
    int unsigned reads;
    int errors;
    int worst;
    int file;
    void'($urandom(SEED));
    ram_reads           = 0;
    start               = 1'b0;
    load_valid          = 1'b0;
    load_address        = '0;
    load_data           = '0;
    window_valid        = 1'b0;
    window_write        = 1'b0;
    window_address      = '0;
    window_write_data   = '0;
    window_write_strobe = '0;
    next_valid          = 1'b0;
    next_kernel         = '0;
    next_transform      = '0;
    advance             = 1'b0;
    abort               = 1'b0;
    blend               = 1'b0;
    quad                = 1'b0;
    read_odd            = 1'b0;
    assign_valid        = 1'b0;
    assign_tag          = '0;
    release_files       = '0;
    read_file           = '0;

    u_clock.reset(4);

    $display("loading random kernels");
    load_random_kernels();
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;

    // Every kernel under every transform
    begin
      int fastest;
      int slowest_reads;
      errors = 0;
      worst = 0;
      fastest = WATCHDOG_CYCLES;
      slowest_reads = 0;
      for (int q = 0; q < KERNEL_COUNT; q++) begin
        for (int t = 0; t < TRANSFORMS; t++) begin
          select_kernel(q, t, cycles, reads);
          errors += file_errors(q, t);
          if (cycles > worst) worst = cycles;
          if (cycles < fastest) fastest = cycles;
          if (int'(reads) > slowest_reads) slowest_reads = int'(reads);
        end
      end
      check(errors == 0, "transforms");
      check(worst <= LOAD_LIMIT, $sformatf("load took %0d cycles", worst));
      check(
          worst == PLAIN_LOAD_CYCLES && fastest == PLAIN_LOAD_CYCLES &&
            slowest_reads == KERNEL_WORDS,
          $sformatf(
          "plain load with QUAD clear took %0d to %0d cycles and %0d reads, expected %0d",
          fastest,
          worst,
          slowest_reads,
          PLAIN_LOAD_CYCLES
          ));
    end
    $display("  transforms: 40 kernels x 8 transforms, %0d errors, load in %0d cycles", errors,
             worst);

    // Skip the load when kernel and transform are active
    select_kernel(17, 2, cycles, reads);
    select_kernel(17, 2, cycles, reads);
    check(reads == 0 && file_errors(17, 2) == 0, $sformatf("skip read %0d words", reads));
    $display("  skip: loaded after %0d cycles with %0d reads", cycles, reads);

    // Same kernel after a transform change loads
    select_kernel(17, 3, cycles, reads);
    check(reads == KERNEL_WORDS && file_errors(17, 3) == 0, "reload after transform change");

    // Kernel SRAM write clears the tag
    load_word(10 * 17 + 3, {4{$urandom}});
    select_kernel(17, 3, cycles, reads);
    check(reads == KERNEL_WORDS && file_errors(17, 3) == 0, $sformatf(
          "load after SRAM write read %0d words", reads));
    $display("  write clears tag: %0d words read", reads);

    // Start clears the tag
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    select_kernel(17, 3, cycles, reads);
    check(reads == KERNEL_WORDS && file_errors(17, 3) == 0, $sformatf(
          "load after start read %0d words", reads));
    $display("  start clears tag: %0d words read", reads);

    // Window writes with strobes, reads back
    errors = 0;
    worst  = 0;
    for (int access = 0; access < WINDOW_ACCESSES; access ++) begin
      int          address;
      int          word;
      int          lane;
      int          latency;
      logic [31:0] data;
      logic [31:0] model;
      logic [ 3:0] strobe;
      logic [31:0] read_data;
      address = int'($urandom_range(KSRAM_DEPTH * KERNEL_LANES - 1));
      word    = address / KERNEL_LANES;
      lane    = address % KERNEL_LANES;
      model   = get_lane(word, lane);
      if ($urandom_range(1) == 1) begin
        data   = $urandom;
        strobe = 4'($urandom_range(15));
        window_access(1'b1, address, data, strobe, read_data, latency);
        for (int byte_index = 0; byte_index < 4; byte_index++) begin
          if (strobe[byte_index]) model[8*byte_index+:8] = data[8*byte_index+:8];
        end
        set_lane(word, lane, model);
      end else begin
        window_access(1'b0, address, '0, '0, read_data, latency);
        if (read_data != model) begin
          errors++;
          if (errors <= 3) begin
            $display("  window read %0d seen %08x expected %08x", address, read_data, model);
          end
        end
      end
      if (latency > worst) worst = latency;
    end
    check(errors == 0 && worst < WATCHDOG_CYCLES, "window accesses");
    $display("  window: %0d accesses, %0d errors, done after %0d cycles", WINDOW_ACCESSES, errors,
             worst);

    // Window at the first and last lane of each kernel set
    begin
      int edge_errors;
      int latency;
      logic [31:0] data;
      logic [31:0] read_data;
      edge_errors = 0;
      foreach (WINDOW_EDGES[edge_index]) begin
        data = $urandom;
        window_access(1'b1, WINDOW_EDGES[edge_index], data, 4'hF, read_data, latency);
        set_lane(WINDOW_EDGES[edge_index] / KERNEL_LANES, WINDOW_EDGES[edge_index] % KERNEL_LANES,
                 data);
      end
      foreach (WINDOW_EDGES[edge_index]) begin
        window_access(1'b0, WINDOW_EDGES[edge_index], '0, '0, read_data, latency);
        if (read_data != get_lane(
                WINDOW_EDGES[edge_index] / KERNEL_LANES, WINDOW_EDGES[edge_index] % KERNEL_LANES
            )) begin
          edge_errors++;
          $display("  window edge %0d seen %08x expected %08x", WINDOW_EDGES[edge_index],
                   read_data, get_lane(WINDOW_EDGES[edge_index] / KERNEL_LANES,
                                       WINDOW_EDGES[edge_index] % KERNEL_LANES));
        end
      end
      check(edge_errors == 0, "window words 0, 399, 400 and 799");
    end

    // Window request while the load port holds the RAM
    begin
      logic [31:0] read_data;
      int          latency;
      fork
        begin
          @(negedge clk);
          for (int word = 0; word < 6; word++) begin
            logic [KSRAM_DATA_WIDTH-1:0] data;
            data         = {4{$urandom}};
            load_valid   = 1'b1;
            load_address = KSRAM_ADDR_WIDTH'(word);
            load_data    = data;
            for (int lane = 0; lane < KERNEL_LANES; lane++) begin
              ref_set_kernel_lane(word, lane, int'(data[32*lane+:32]));
            end
            @(negedge clk);
          end
          load_valid = 1'b0;
        end
        begin
          @(negedge clk);
          window_access(1'b0, 5, '0, '0, read_data, latency);
        end
      join
      check(read_data == ref_get_kernel_lane(1, 1) && latency >= 5, $sformatf(
            "window behind load port, latency %0d", latency));
      $display("  window behind load port: done after %0d cycles", latency);
    end

    // Coefficients after window writes
    errors = 0;
    for (int q = 0; q < KERNEL_COUNT; q += 7) begin
      select_kernel(q, q % TRANSFORMS, cycles, reads);
      errors += file_errors(q, q % TRANSFORMS);
    end
    check(errors == 0, "coefficients after window writes");

    // Blend mode: load six tags and read every file
    begin
      int          file;
      int          files        [POOL_FILES];
      int          tags         [POOL_FILES] [2];
      int unsigned reads_before;
      bit          distinct;
      $display("blend mode");
      start_job(1'b1);
      check(file_valid == '0 && !next_ready,
            "blend start clears the pool and idles the plain port");
      reads_before = ram_reads;
      errors = 0;
      distinct = 1'b1;
      worst = 0;
      for (int slot = 0; slot < POOL_FILES; slot++) begin
        tags[slot][0] = 5 * slot + 2;
        tags[slot][1] = (slot + 3) % TRANSFORMS;
        assign_timed(tags[slot][0], tags[slot][1], files[slot], cycles);
        if (slot == 0 || cycles != worst) begin
          $display("  file %0d valid %0d cycles after its assignment", files[slot], cycles);
        end
        if (cycles > worst) worst = cycles;
        for (int other = 0; other < slot; other++) begin
          if (files[other] == files[slot]) distinct = 1'b0;
        end
      end
      check(distinct && file_valid == '1, "six tags fill six distinct files");
      check(worst == BLEND_LOAD_CYCLES, $sformatf(
            "blend load with QUAD clear valid after %0d cycles, expected %0d",
            worst,
            BLEND_LOAD_CYCLES
            ));
      check(ram_reads - reads_before == POOL_FILES * KERNEL_WORDS, $sformatf(
            "six loads read %0d words", ram_reads - reads_before));
      for (int slot = 0; slot < POOL_FILES; slot++) begin
        int file_errors_seen;
        read_errors(files[slot], tags[slot][0], tags[slot][1], file_errors_seen);
        errors += file_errors_seen;
      end
      check(errors == 0, "every file read back");
      $display("  every file: 6 loads, %0d words read, %0d coefficient errors",
               ram_reads - reads_before, errors);

      // Registered select, the file named in one cycle shows in the next
      errors = 0;
      @(negedge clk);
      read_file = POOL_INDEX_WIDTH'(files[0]);
      for (int step = 0; step < 3 * POOL_FILES; step++) begin
        int slot;
        int previous;
        @(negedge clk);
        previous = (step + POOL_FILES - 1) % POOL_FILES;
        slot = step % POOL_FILES;
        if (step > 0 && file_errors(tags[previous][0], tags[previous][1]) != 0) errors++;
        read_file = POOL_INDEX_WIDTH'(files[slot]);
        #SETTLE;
        if (step > 0 && file_errors(tags[previous][0], tags[previous][1]) != 0) errors++;
      end
      check(errors == 0, "registered select timing");
      $display("  registered select: %0d cycles with the wrong file", errors);

      // Release all, then reuse a resident tag at once without a load
      for (int slot = 0; slot < POOL_FILES; slot++) release_file(files[slot]);
      check(file_count(files[0]) == 0 && file_count(files[5]) == 0, "counts back to zero");
      reads_before = ram_reads;
      begin
        int waited;
        assign_kernel(tags[3][0], tags[3][1], file, waited);
        check(file == files[3] && waited == 0 && ram_reads == reads_before, $sformatf(
              "reuse gave file %0d after %0d cycles and %0d reads",
              file,
              waited,
              ram_reads - reads_before
              ));
        read_errors(file, tags[3][0], tags[3][1], errors);
        check(errors == 0 && file_count(file) == 1, "reused file coefficients and count");
        $display("  reuse: file %0d taken after %0d cycles with %0d reads", file, waited,
                 ram_reads - reads_before);
      end

      // Count every assignment, hold the one past the limit until a release
      begin
        int waited;
        int held;
        held = file;
        for (int count = 2; count <= COUNT_LIMIT; count++) begin
          assign_kernel(tags[3][0], tags[3][1], file, waited);
        end
        check(file == held && file_count(held) == COUNT_LIMIT, $sformatf(
              "count %0d after %0d assignments", file_count(held), COUNT_LIMIT));
        fork
          assign_kernel(tags[3][0], tags[3][1], file, waited);
          begin
            repeat (5) @(negedge clk);
            release_file(held);
          end
        join
        check(waited >= 5 && file == held && file_count(held) == COUNT_LIMIT, $sformatf(
              "assignment at the limit waited %0d cycles, count %0d", waited, file_count(held)));
        for (int count = 0; count < COUNT_LIMIT; count++) release_file(held);
        check(file_count(held) == 0, "count back to zero after the releases");
        $display("  counts: limit %0d held an assignment for %0d cycles", COUNT_LIMIT, waited);
      end
    end

    // Bins A, B, A: a counted file is never reloaded, a freed one is
    begin
      int file_a;
      int file_c;
      int file_d;
      int file_b[POOL_FILES-1];
      int waited;
      int unsigned reads_before;
      $display("bins A, B, A");
      start_job(1'b1);
      assign_loaded(30, 1, file_a);
      for (int slot = 0; slot < POOL_FILES - 1; slot++) begin
        assign_loaded(8 * slot + 1, 2, file_b[slot]);
        release_file(file_b[slot]);
      end
      check(file_a == 0 && file_valid == '1, $sformatf("A in file %0d, pool full", file_a));
      assign_loaded(33, 0, file_c);
      read_errors(file_a, 30, 1, errors);
      check(file_c != file_a && file_valid[file_a] && errors == 0, $sformatf(
            "counted file %0d kept A while C loaded into file %0d", file_a, file_c));
      reads_before = ram_reads;
      assign_kernel(30, 1, file, waited);
      check(file == file_a && ram_reads == reads_before && file_count(file_a) == 2,
            "A again shares its file");
      release_file(file_a);
      release_file(file_a);
      assign_loaded(39, 3, file_d);
      read_errors(file_d, 39, 3, errors);
      check(file_d == file_a && errors == 0, $sformatf("freed file %0d reloaded with D", file_d));
      $display("  A in file %0d kept while counted, C went to file %0d, D reloaded file %0d",
               file_a, file_c, file_d);
    end

    // Abort during a load, then a new job
    begin
      int file_abort;
      int waited;
      int unsigned reads_at_abort;
      $display("abort during a load");
      start_job(1'b1);
      assign_kernel(21, 4, file_abort, waited);
      repeat (4) @(negedge clk);
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      reads_at_abort = ram_reads;
      repeat (2 * LOAD_LIMIT) @(negedge clk);
      check(!file_valid[file_abort] && ram_reads == reads_at_abort, $sformatf(
            "aborted load left file %0d valid %0b after %0d more reads",
            file_abort,
            file_valid[file_abort],
            ram_reads - reads_at_abort
            ));
      start_job(1'b1);
      reads_at_abort = ram_reads;
      assign_loaded(21, 4, file);
      read_errors(file, 21, 4, errors);
      check(ram_reads - reads_at_abort == KERNEL_WORDS && errors == 0 && file_count(file) == 1,
            "new job loads the aborted tag in full");
      $display("  aborted file %0d stayed invalid, the next job loaded %0d words", file_abort,
               ram_reads - reads_at_abort);
    end

    // Kernel SRAM writes clear the tags
    begin
      int file_first;
      int file_second;
      int latency;
      logic [31:0] read_data;
      logic [31:0] data;
      int unsigned reads_before;
      $display("kernel writes clear the tags");
      start_job(1'b1);
      assign_loaded(12, 5, file_first);
      assign_loaded(13, 6, file_second);
      release_file(file_first);
      release_file(file_second);
      load_word(10 * 12 + 4, {4{$urandom}});
      check(file_valid == '0, "load-port write clears every valid bit");
      reads_before = ram_reads;
      assign_loaded(12, 5, file);
      read_errors(file, 12, 5, errors);
      check(ram_reads - reads_before == KERNEL_WORDS && errors == 0,
            "tag loaded again after a load-port write");
      release_file(file);
      data = $urandom;
      window_access(1'b1, KERNEL_LANES * (10 * 13 + 9) + 2, data, 4'hF, read_data, latency);
      ref_set_kernel_lane(10 * 13 + 9, 2, int'(data));
      check(file_valid == '0, "window write clears every valid bit");
      reads_before = ram_reads;
      assign_loaded(13, 6, file);
      read_errors(file, 13, 6, errors);
      check(ram_reads - reads_before == KERNEL_WORDS && errors == 0,
            "tag loaded again after a window write");
      $display("  both writes cleared the tags and the tags loaded again");
    end

    // Plain mode after blend jobs
    begin
      $display("plain mode after blend");
      start_job(1'b0);
      check(file_valid == '0 && next_ready, "plain start clears the pool");
      select_kernel(12, 5, cycles, reads);
      check(reads == KERNEL_WORDS && file_errors(12, 5) == 0, "first plain load after blend");
      select_kernel(12, 5, cycles, reads);
      check(reads == 0 && file_errors(12, 5) == 0, "plain skip after blend");
      select_kernel(7, 1, cycles, reads);
      check(reads == KERNEL_WORDS && file_errors(7, 1) == 0 && file_valid == '0,
            "plain load leaves the pool tags invalid");
      $display("  plain loads and skip as before");
    end


    // Quad mode in plain jobs: both halves of every kernel under transforms 0 to 3
    begin
      int even_errors;
      int odd_seen_errors;
      int late;
      int fastest;
      int word_count_errors;
      bit early;
      $display("quad mode, plain jobs");
      start_job(1'b0, 1'b1);
      even_errors = 0;
      odd_seen_errors = 0;
      late = 0;
      worst = 0;
      fastest = WATCHDOG_CYCLES;
      word_count_errors = 0;
      for (int q = 0; q < KERNEL_COUNT; q++) begin
        for (int t = 0; t < SIGN_TRANSFORMS; t++) begin
          int seen;
          select_kernel(q, t, cycles, reads);
          if (reads != QUAD_LOAD_WORDS) word_count_errors++;
          if (cycles > worst) worst = cycles;
          if (cycles < fastest) fastest = cycles;
          even_errors += file_errors(q, t);
          odd_check(0, q, t, seen, early);
          odd_seen_errors += seen;
          if (early) late++;
        end
      end
      check(even_errors == 0 && odd_seen_errors == 0, $sformatf(
            "quad plain: 40 kernels x 4 transforms, %0d even and %0d odd errors",
            even_errors,
            odd_seen_errors
            ));
      check(late == 0, "quad plain: the half select shows one cycle after it is named");
      check(word_count_errors == 0 && worst == QUAD_LOAD_CYCLES && fastest == QUAD_LOAD_CYCLES,
            $sformatf(
            "quad plain load took %0d to %0d cycles, expected %0d, %0d loads not of 20 words",
            fastest,
            worst,
            QUAD_LOAD_CYCLES,
            word_count_errors
            ));

      // Skip an unchanged kernel in a quad job
      select_kernel(22, 3, cycles, reads);
      select_kernel(22, 3, cycles, reads);
      odd_check(0, 22, 3, errors, early);
      check(reads == 0 && errors == 0 && file_errors(22, 3) == 0, $sformatf(
            "quad plain skip read %0d words", reads));

      // Abort a quad load after the even half, the next load reads both halves again
      @(negedge clk);
      next_valid     = 1'b1;
      next_kernel    = KERNEL_INDEX_WIDTH'(9);
      next_transform = TRANSFORM_WIDTH'(1);
      while (!next_ready) @(negedge clk);
      @(negedge clk);
      next_valid = 1'b0;
      repeat (KERNEL_WORDS + 3) @(negedge clk);
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      check(!next_loaded && file_errors(22, 3) == 0, "quad plain abort keeps the active file");
      odd_check(0, 22, 3, errors, early);
      check(errors == 0, "quad plain abort keeps the odd half of the active file");
      select_kernel(9, 1, cycles, reads);
      odd_check(0, 9, 1, errors, early);
      check(reads == QUAD_LOAD_WORDS && errors == 0 && file_errors(9, 1) == 0, $sformatf(
            "quad plain load after an abort read %0d words", reads));
    end

    // Odd -512 and 511 in both halves of three kernels, shown negated and not under transforms
    // 0 to 3. Transform 0 negates no odd coefficient of the file.
    begin
      int extreme_errors;
      int seen;
      int lowest_negated[SIGN_TRANSFORMS];
      int lowest_kept[SIGN_TRANSFORMS];
      int highest_negated[SIGN_TRANSFORMS];
      int highest_kept[SIGN_TRANSFORMS];
      bit early;
      bit covered;
      $display("odd -512 and 511");
      extreme_errors = 0;
      for (int t = 0; t < SIGN_TRANSFORMS; t++) begin
        lowest_negated[t]  = 0;
        lowest_kept[t]     = 0;
        highest_negated[t] = 0;
        highest_kept[t]    = 0;
      end
      foreach (EXTREME_KERNELS[kernel_index]) begin
        int q;
        q = EXTREME_KERNELS[kernel_index];
        // Write -512, 511 and a random value in turn, the odd centre as -512
        for (int set = 0; set < KERNEL_SETS; set++) begin
          for (int word = 0; word < KERNEL_WORDS; word++) begin
            logic [KSRAM_DATA_WIDTH-1:0] data;
            for (int lane = 0; lane < KERNEL_LANES; lane++) begin
              data[32*lane+:32] = $urandom;
            end
            for (int slot = 0; slot < COEFS_PER_WORD; slot++) begin
              int s;
              s = COEFS_PER_WORD * word + slot;
              if (s < COEF_COUNT) begin
                case ((s + kernel_index) % 3)
                  0: data[COEF_WIDTH*slot+:COEF_WIDTH] = COEF_WIDTH'(COEF_LOWEST);
                  1: data[COEF_WIDTH*slot+:COEF_WIDTH] = COEF_WIDTH'(ODD_MAX);
                  default: ;
                endcase
                if (set == 1 && s == COEF_COUNT - 1) begin
                  data[COEF_WIDTH*slot+:COEF_WIDTH] = COEF_WIDTH'(COEF_LOWEST);
                end
              end
            end
            load_word(set * ODD_FIRST_WORD + KERNEL_WORDS * q + word, data);
          end
        end
        for (int t = 0; t < SIGN_TRANSFORMS; t++) begin
          select_kernel(q, t, cycles, reads);
          odd_check(0, q, t, seen, early);
          extreme_errors += seen;
          if (reads != QUAD_LOAD_WORDS || early) extreme_errors++;
          for (int index = 0; index < ODD_COEF_COUNT; index++) begin
            case (odd_stored_source(
                q, t, index
            ))
              COEF_LOWEST: begin
                if (odd_negated(t, index)) lowest_negated[t]++;
                else lowest_kept[t]++;
              end
              ODD_MAX: begin
                if (odd_negated(t, index)) highest_negated[t]++;
                else highest_kept[t]++;
              end
              default: ;
            endcase
          end
        end
      end
      covered = 1'b1;
      for (int t = 0; t < SIGN_TRANSFORMS; t++) begin
        if (lowest_kept[t] == 0 || highest_kept[t] == 0) covered = 1'b0;
        if (t > 0 && (lowest_negated[t] == 0 || highest_negated[t] == 0)) covered = 1'b0;
        $display("  transform %0d: -512 shown negated %0d, kept %0d; 511 negated %0d, kept %0d", t,
                 lowest_negated[t], lowest_kept[t], highest_negated[t], highest_kept[t]);
      end
      check(extreme_errors == 0, $sformatf(
            "odd -512 read as -511 and 511 exact in both halves, %0d errors", extreme_errors));
      check(covered, "odd -512 and 511 shown negated and not under every transform");
    end

    // Quad mode in blend jobs: a file is valid once both halves are loaded
    begin
      int files[POOL_FILES];
      int tags[POOL_FILES][2];
      int unsigned reads_before;
      int seen;
      int latency;
      bit early;
      logic [31:0] read_data;
      logic [31:0] data;
      $display("quad mode, blend jobs");
      start_job(1'b1, 1'b1);
      reads_before = ram_reads;
      errors = 0;
      worst = 0;
      for (int slot = 0; slot < POOL_FILES; slot++) begin
        tags[slot][0] = 7 * slot + 3;
        tags[slot][1] = slot % SIGN_TRANSFORMS;
        assign_timed(tags[slot][0], tags[slot][1], files[slot], cycles);
        if (cycles > worst) worst = cycles;
      end
      check(file_valid == '1 && worst == BLEND_QUAD_LOAD_CYCLES, $sformatf(
            "quad blend: six files valid %0d cycles after assignment, expected %0d",
            worst,
            BLEND_QUAD_LOAD_CYCLES
            ));
      check(ram_reads - reads_before == POOL_FILES * QUAD_LOAD_WORDS, $sformatf(
            "quad blend: six loads read %0d words", ram_reads - reads_before));
      for (int slot = 0; slot < POOL_FILES; slot++) begin
        odd_check(files[slot], tags[slot][0], tags[slot][1], seen, early);
        errors += seen;
        if (early) errors++;
      end
      check(errors == 0, "quad blend: both halves of every file, registered half select");

      // Write an odd word through the load port, every valid bit clears
      for (int slot = 0; slot < POOL_FILES; slot++) release_file(files[slot]);
      load_word(ODD_FIRST_WORD + KERNEL_WORDS * tags[2][0] + 4, {4{$urandom}});
      check(file_valid == '0, "quad blend: load-port write of an odd word clears every valid bit");
      reads_before = ram_reads;
      assign_loaded(tags[2][0], tags[2][1], files[2]);
      odd_check(files[2], tags[2][0], tags[2][1], errors, early);
      check(ram_reads - reads_before == QUAD_LOAD_WORDS && errors == 0 && !early,
            "quad blend: tag loaded again with the new odd word");
      release_file(files[2]);

      // Write an odd word through the window, every valid bit clears
      data = $urandom;
      window_access(1'b1, KERNEL_LANES * (ODD_FIRST_WORD + KERNEL_WORDS * tags[2][0] + 9) + 1, data,
                    4'hF, read_data, latency);
      set_lane(ODD_FIRST_WORD + KERNEL_WORDS * tags[2][0] + 9, 1, data);
      check(file_valid == '0, "quad blend: window write of an odd word clears every valid bit");
      reads_before = ram_reads;
      assign_loaded(tags[2][0], tags[2][1], files[2]);
      odd_check(files[2], tags[2][0], tags[2][1], errors, early);
      check(ram_reads - reads_before == QUAD_LOAD_WORDS && errors == 0 && !early,
            "quad blend: tag loaded again with the new window word");
      release_file(files[2]);

      // Window reads of odd words leave the valid bits
      window_access(1'b0, KERNEL_LANES * ODD_FIRST_WORD, '0, '0, read_data, latency);
      check(file_valid[files[2]] && read_data == get_lane(ODD_FIRST_WORD, 0),
            "quad blend: window read of an odd word keeps the valid bits");

      // An even write clears the valid bits of a quad job too
      load_word(KERNEL_WORDS * tags[2][0], {4{$urandom}});
      check(file_valid == '0, "quad blend: load-port write of an even word clears every valid bit");
    end

    // Gated and free clocks on one edge
    // The file halves sit behind clock gates and the select register on the free clock. Name a
    // file while a quad load rewrites it. The select register must take the old half on the
    // edge that writes the new one and the new half one edge later. On the even write edge the
    // SRAM also presents the next word, which the transform checks would catch if the gated
    // flops took it.
    begin
      int file_old;
      int file_new;
      int waited;
      int old_errors;
      int new_errors;
      int edge_errors;
      int later_errors;
      int steps;
      bit exchanged;
      $display("gated and free clocks on one edge");
      start_job(1'b1, 1'b1);
      assign_loaded(12, 1, file_old);
      release_file(file_old);
      start_job(1'b1, 1'b1);
      @(negedge clk);
      read_file = POOL_INDEX_WIDTH'(file_old);
      read_odd  = 1'b0;
      assign_kernel(20, 3, file_new, waited);
      exchanged = (file_new == file_old);
      for (int odd = 0; odd < 2; odd++) begin
        read_odd = 1'(odd);
        steps = 0;
        while (!half_write(
            file_new, 1'(odd)
        ) && steps < WATCHDOG_CYCLES) begin
          @(negedge clk);
          steps++;
        end
        @(negedge clk);
        edge_errors = half_errors(12, 1, 1'(odd), 1'b1);
        new_errors  = half_errors(20, 3, 1'(odd), 1'b0);
        exchanged &= (steps < WATCHDOG_CYCLES) && (edge_errors == 0) && (new_errors != 0);
        @(negedge clk);
        old_errors   = half_errors(12, 1, 1'(odd), 1'b0);
        later_errors = half_errors(20, 3, 1'(odd), 1'b1);
        exchanged &= (old_errors != 0) && (later_errors == 0);
        $display("  %s half: %0d errors against old on the write edge, %0d against new after it",
                 (odd != 0) ? "odd" : "even", edge_errors, later_errors);
      end
      read_odd = 1'b0;
      check(exchanged, $sformatf(
            "gated file %0d and free select register exchange data on one edge", file_new));
      release_file(file_new);
    end

    // QUAD clear after quad jobs keeps the even timing
    begin
      int file_plain;
      $display("QUAD clear after quad jobs");
      start_job(1'b0, 1'b0);
      select_kernel(31, 2, cycles, reads);
      check(cycles == PLAIN_LOAD_CYCLES && reads == KERNEL_WORDS && file_errors(31, 2) == 0,
            $sformatf("plain load after quad jobs took %0d cycles and %0d reads", cycles, reads));
      start_job(1'b1, 1'b0);
      assign_timed(31, 2, file_plain, cycles);
      read_errors(file_plain, 31, 2, errors);
      check(cycles == BLEND_LOAD_CYCLES && errors == 0, $sformatf(
            "blend load after quad jobs valid after %0d cycles", cycles));
    end

    tally.finish();
  end

endmodule
