// Block map unit test

module tb_bmap;

  import ngb_pkg::*;
  import ngb_unit_pkg::*;

  localparam int SEED = 5;
  localparam int CYCLES_PER_PHASE = 3000;
  localparam int MAX_REPORTS = 8;

  logic clk;
  logic rst_n;
  phase_e phase;
  logic [BMAP_CLIENTS-1:0] valid;
  bmap_request_t [BMAP_CLIENTS-1:0] request;
  logic [BMAP_CLIENTS-1:0] grant;
  logic [BMAP_CLIENTS-1:0] read_valid;
  logic [RECORD_WIDTH-1:0] read_data;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  ngb_bmap u_bmap (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_phase     (phase),
      .i_valid     (valid),
      .i_request   (request),
      .o_grant     (grant),
      .o_read_valid(read_valid),
      .o_read_data (read_data)
  );

  logic [RECORD_WIDTH-1:0] memory[BMAP_DEPTH];
  ngb_unit_tally tally = new("block map");
  ngb_unit_errors errors = new("error", MAX_REPORTS);

  // Expected grant from phase and priority
  function automatic logic [BMAP_CLIENTS-1:0] expected_grant(input phase_e at_phase,
                                                             input logic [BMAP_CLIENTS-1:0] active);
    logic [BMAP_CLIENTS-1:0] result;
    result = '0;
    case (at_phase)
      PHASE_PASS1, PHASE_FIELD: begin
        if (active[BMAP_ORIENT]) begin
          result[BMAP_ORIENT] = 1'b1;
        end else begin
          result[BMAP_SEGM] = active[BMAP_SEGM];
        end
      end
      PHASE_PASS2, PHASE_FILLIN: result[BMAP_FREQ] = active[BMAP_FREQ];
      PHASE_PASS3: result[BMAP_GABOR] = active[BMAP_GABOR];
      PHASE_DRAIN: result[BMAP_WDMA] = active[BMAP_WDMA];
      default: result = '0;
    endcase
    return result;
  endfunction

  function automatic bmap_request_t random_request(input bit allow_write);
    bmap_request_t value;
    value.write = allow_write && $urandom_range(0, 1) == 1;
    value.address = BLOCK_INDEX_WIDTH'($urandom_range(0, BMAP_DEPTH - 1));
    value.write_data = $urandom();
    value.write_mask = $urandom_range(0, 3) == 0 ? '1 : $urandom();
    return value;
  endfunction

  // Drive random clients through one phase and check every cycle
  task automatic run_phase(input phase_e at_phase);
    logic [BMAP_CLIENTS-1:0] read_expected;
    logic [RECORD_WIDTH-1:0] data_expected;
    int accesses;
    accesses = 0;
    read_expected = '0;
    data_expected = '0;
    phase = at_phase;
    for (int cycle = 0; cycle < CYCLES_PER_PHASE; cycle++) begin
      logic [BMAP_CLIENTS-1:0] wanted;
      // New requests for clients not waiting
      for (int client = 0; client < BMAP_CLIENTS; client++) begin
        if (!valid[client] && $urandom_range(0, 2) != 0) begin
          valid[client]   = 1'b1;
          request[client] = random_request(1'b1);
        end
      end
      #1;
      wanted = expected_grant(at_phase, valid);
      if (grant !== wanted) begin
        errors.add(
            $sformatf(
            "phase %s valid %05b: grant %05b, expected %05b", at_phase.name(), valid, grant, wanted
            ));
      end
      read_expected = '0;
      for (int client = 0; client < BMAP_CLIENTS; client++) begin
        if (wanted[client]) begin
          bmap_request_t value;
          value = request[client];
          accesses++;
          if (value.write) begin
            memory[value.address] = (memory[value.address] & ~value.write_mask) |
                (value.write_data & value.write_mask);
          end else begin
            read_expected[client] = 1'b1;
            data_expected = memory[value.address];
          end
        end
      end
      @(negedge clk);
      valid = valid & ~wanted;
      if (read_valid !== read_expected ||
          (read_expected != '0 && read_data !== data_expected)) begin
        errors.add($sformatf(
                   "read valid %05b data %08h, expected %05b data %08h",
                   read_valid,
                   read_data,
                   read_expected,
                   data_expected
                   ));
      end
    end
    tally.judge({"phase ", at_phase.name()}, errors.count == 0, $sformatf("%0d accesses", accesses),
                $sformatf("%0d errors", errors.count));
    errors.clear();
  endtask

  initial begin
    void'($urandom(SEED));
    phase   = PHASE_IDLE;
    valid   = '0;
    request = '0;

    u_clock.reset(5);

    // Write every record with a full mask
    phase = PHASE_PASS1;
    for (int address = 0; address < BMAP_DEPTH; address++) begin
      @(negedge clk);
      memory[address] = $urandom();
      valid[BMAP_ORIENT] = 1'b1;
      request[BMAP_ORIENT] = '{
          write: 1'b1,
          address: BLOCK_INDEX_WIDTH'(address),
          write_data: memory[address],
          write_mask: '1
      };
    end
    @(negedge clk);
    valid = '0;

    // Every phase with random traffic, idle phases grant nothing
    run_phase(PHASE_PASS1);
    run_phase(PHASE_FIELD);
    run_phase(PHASE_PASS2);
    run_phase(PHASE_FILLIN);
    run_phase(PHASE_PASS3);
    run_phase(PHASE_DRAIN);
    run_phase(PHASE_FILL);
    run_phase(PHASE_KLOAD);
    run_phase(PHASE_DRAIN);

    tally.finish();
  end

endmodule
