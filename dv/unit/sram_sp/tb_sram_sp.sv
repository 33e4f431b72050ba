// RAM wrapper test

module tb_sram_sp;
  import ngb_unit_pkg::*;

  localparam int SHAPES = 3;
  localparam int MAX_WIDTH = 128;
  localparam int DEPTHS[SHAPES] = '{800, 800, 400};
  localparam int WIDTHS[SHAPES] = '{64, 128, 32};
  localparam int CYCLES = 20000;

  typedef logic [MAX_WIDTH-1:0] word_t;

  logic clk;
  logic done;
  int checks[SHAPES];
  int mismatches[SHAPES];
  int sweep_mismatches[SHAPES];
  bit sweep_done[SHAPES];

  // Free clock, the RAM has no reset
  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n()
  );

  for (genvar shape = 0; shape < SHAPES; shape++) begin : g_shape
    localparam int DEPTH = DEPTHS[shape];
    localparam int WIDTH = WIDTHS[shape];
    localparam int ADDR_WIDTH = $clog2(DEPTH);

    logic enable;
    logic write;
    logic [ADDR_WIDTH-1:0] addr;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] wmask;
    logic [WIDTH-1:0] rdata;

    // Reference contents with a mask of bits written so far
    logic [WIDTH-1:0] model[DEPTH];
    logic [WIDTH-1:0] model_known[DEPTH];
    logic [WIDTH-1:0] expected;
    logic [WIDTH-1:0] expected_known;

    ngb_sram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk   (clk),
        .i_enable(enable),
        .i_write (write),
        .i_addr  (addr),
        .i_wdata (wdata),
        .i_wmask (wmask),
        .o_rdata (rdata)
    );

    function automatic logic [WIDTH-1:0] random_word();
      word_t word;
      for (int part = 0; part < MAX_WIDTH / 32; part++) begin
        word[part*32+:32] = $urandom();
      end
      return word[WIDTH-1:0];
    endfunction

    // Drive one access per cycle in the low half
    initial begin
      int unsigned mask_kind;
      enable = 1'b0;
      write = 1'b0;
      addr = '0;
      wdata = '0;
      wmask = '0;
      expected_known = '0;
      for (int index = 0; index < DEPTH; index++) begin
        model_known[index] = '0;
      end
      checks[shape] = 0;
      mismatches[shape] = 0;
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);

        // Check the held read data
        if ((rdata & expected_known) !== (expected & expected_known)) begin
          mismatches[shape]++;
          if (mismatches[shape] <= 5) begin
            $display("  mismatch shape %0dx%0d cycle %0d: read %h expected %h known %h", DEPTH,
                     WIDTH, cycle, rdata, expected, expected_known);
          end
        end
        checks[shape]++;

        // Pick the next access, biased to a small address window so reads hit writes. The
        // window walks over the whole depth during the run.
        enable = ($urandom_range(3) != 0);
        write  = 1'($urandom_range(1));
        addr   = ADDR_WIDTH'(($urandom_range(31) + cycle * (DEPTH - 32) / CYCLES) % DEPTH);
        if ($urandom_range(15) == 0) begin
          addr = ADDR_WIDTH'(DEPTH - 1);
        end
        wdata = random_word();
        mask_kind = $urandom_range(3);
        case (mask_kind)
          0: wmask = '1;
          1: wmask = '0;
          default: wmask = random_word();
        endcase

        // Update the reference at the coming edge
        @(posedge clk);
        if (enable && write) begin
          model[addr] = (model[addr] & ~wmask) | (wdata & wmask);
          model_known[addr] = model_known[addr] | wmask;
        end else if (enable) begin
          expected = model[addr];
          expected_known = model_known[addr];
        end
      end

      // Write every word, then read every word back, so that an address that aliases another
      // shows as a mismatch
      sweep_mismatches[shape] = 0;
      for (int index = 0; index < DEPTH; index++) begin
        @(negedge clk);
        enable = 1'b1;
        write = 1'b1;
        addr = ADDR_WIDTH'(index);
        wdata = random_word();
        wmask = '1;
        model[index] = wdata;
      end
      for (int index = 0; index <= DEPTH; index++) begin
        @(negedge clk);
        if (index > 0 && rdata !== model[index-1]) begin
          sweep_mismatches[shape]++;
          if (sweep_mismatches[shape] <= 5) begin
            $display("  sweep mismatch shape %0dx%0d word %0d: read %h expected %h", DEPTH, WIDTH,
                     index - 1, rdata, model[index-1]);
          end
        end
        enable = index < DEPTH;
        write  = 1'b0;
        addr   = ADDR_WIDTH'(index % DEPTH);
      end
      enable = 1'b0;
      sweep_done[shape] = 1'b1;
    end
  end

  // Report each shape
  ngb_unit_tally tally = new("RAM wrapper");

  initial begin
    sweep_done = '{default: 1'b0};
    repeat (CYCLES + 2) @(posedge clk);
    wait (sweep_done.and() == 1'b1);
    for (int shape = 0; shape < SHAPES; shape++) begin
      tally.judge($sformatf("%0d x %0d", DEPTHS[shape], WIDTHS[shape]),
                  mismatches[shape] == 0 && checks[shape] == CYCLES, $sformatf(
                  "%0d cycles checked", checks[shape]), $sformatf(
                  "%0d mismatches in %0d cycles checked", mismatches[shape], checks[shape]));
      tally.judge($sformatf("%0d x %0d every word", DEPTHS[shape], WIDTHS[shape]),
                  sweep_mismatches[shape] == 0, $sformatf(
                  "%0d words written and read back", DEPTHS[shape]), $sformatf(
                  "%0d of %0d words read back wrong", sweep_mismatches[shape], DEPTHS[shape]));
    end
    tally.finish();
  end

endmodule
