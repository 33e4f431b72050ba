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

  ngb_kbank u_kbank (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_start              (start),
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
      ref_set_kernel_lane(word, lane, int'(data[32*lane+:32]));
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
  function automatic int file_errors(input int q, input int t);
    int                                      errors;
    logic        [COEF_COUNT*COEF_WIDTH-1:0] flat;
    logic signed [           COEF_WIDTH-1:0] value;
    errors = 0;
    flat   = coefficients;
    for (int index = 0; index < COEF_COUNT; index++) begin
      value = flat[COEF_WIDTH*index+:COEF_WIDTH];
      if (int'(value) != ref_coefficient(q, t, index)) begin
        errors++;
        if (errors <= 3) begin
          $display("  kernel %0d transform %0d coefficient %0d seen %0d expected %0d", q, t, index,
                   value, ref_coefficient(q, t, index));
        end
      end
    end
    return errors;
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

    u_clock.reset(4);

    $display("loading random kernels");
    load_random_kernels();
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;

    // Every kernel under every transform
    errors = 0;
    worst  = 0;
    for (int q = 0; q < KERNEL_COUNT; q++) begin
      for (int t = 0; t < TRANSFORMS; t++) begin
        select_kernel(q, t, cycles, reads);
        errors += file_errors(q, t);
        if (cycles > worst) worst = cycles;
      end
    end
    check(errors == 0, "transforms");
    check(worst <= LOAD_LIMIT, $sformatf("load took %0d cycles", worst));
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
      model   = ref_get_kernel_lane(word, lane);
      if ($urandom_range(1) == 1) begin
        data   = $urandom;
        strobe = 4'($urandom_range(15));
        window_access(1'b1, address, data, strobe, read_data, latency);
        for (int byte_index = 0; byte_index < 4; byte_index++) begin
          if (strobe[byte_index]) model[8*byte_index+:8] = data[8*byte_index+:8];
        end
        ref_set_kernel_lane(word, lane, int'(model));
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

    tally.finish();
  end

endmodule
