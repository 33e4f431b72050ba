// Register block
module ngb_csr
  import ngb_pkg::*;
#(
    parameter bit SENSOR_BUILD = 1'b0
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // APB4 slave
    input  logic                                     i_psel,
    input  logic                                     i_penable,
    input  logic                                     i_pwrite,
    input  logic          [      APB_ADDR_WIDTH-1:0] i_paddr,
    input  logic          [      APB_DATA_WIDTH-1:0] i_pwdata,
    input  logic          [                     3:0] i_pstrb,
    output logic          [      APB_DATA_WIDTH-1:0] o_prdata,
    output logic                                     o_pready,
    output logic                                     o_pslverr,
    output logic                                     o_irq,
    // Commands and configuration to the sequencer
    output logic                                     o_start,
    output logic                                     o_abort,
    output logic                                     o_kload,
    output logic                                     o_kload_odd,
    output job_config_t                              o_config,
    output logic          [      AXI_ADDR_WIDTH-1:0] o_kernel_base,
    output logic          [      AXI_ADDR_WIDTH-1:0] o_odd_kernel_base,
    output logic                                     o_kernels_valid,
    output logic                                     o_odd_kernels_valid,
    output logic                                     o_window_active,
    output logic                                     o_status_pending,
    output logic                                     o_apb_access,
    // State and events from the sequencer
    input  logic                                     i_busy,
    input  logic                                     i_kload_busy,
    input  logic                                     i_stopped,
    input  phase_e                                   i_phase,
    input  logic                                     i_job_done,
    input  logic                                     i_job_error,
    input  logic                                     i_job_aborted,
    input  logic                                     i_kload_done,
    input  logic                                     i_kload_ok,
    input  logic                                     i_error_valid,
    input  error_report_t                            i_error,
    // Status of the last pass 4 from the thinning unit
    input  logic                                     i_thin_status_valid,
    input  logic          [THIN_ITERATION_WIDTH-1:0] i_thin_iterations,
    input  logic                                     i_thin_converged,
    // Clock-enable counter inputs
    input  logic          [          UNIT_COUNT-1:0] i_unit_enables,
    input  logic                                     i_tree_enable,
    input  logic                                     i_norm_enable,
    input  logic                                     i_load_wait,
    // Kernel window to the kernel bank
    output logic                                     o_window_valid,
    output logic                                     o_window_write,
    output logic          [   WINDOW_WORD_WIDTH-1:0] o_window_address,
    output logic          [      APB_DATA_WIDTH-1:0] o_window_write_data,
    output logic          [                     3:0] o_window_write_strobe,
    input  logic                                     i_window_done,
    input  logic          [      APB_DATA_WIDTH-1:0] i_window_read_data
);

  // Register offsets
  typedef logic [APB_ADDR_WIDTH-1:0] offset_t;
  localparam offset_t OFFSET_ID = 15'h000;
  localparam offset_t OFFSET_CTRL = 15'h004;
  localparam offset_t OFFSET_STATUS = 15'h008;
  localparam offset_t OFFSET_IRQ_STATUS = 15'h00C;
  localparam offset_t OFFSET_IRQ_ENABLE = 15'h010;
  localparam offset_t OFFSET_KVALID = 15'h014;
  localparam offset_t OFFSET_ERR_CAUSE = 15'h018;
  localparam offset_t OFFSET_ERR_ADDR = 15'h01C;
  localparam offset_t OFFSET_WIDTH = 15'h020;
  localparam offset_t OFFSET_HEIGHT = 15'h024;
  localparam offset_t OFFSET_VAR_THRESHOLD = 15'h028;
  localparam offset_t OFFSET_COH_THRESHOLD = 15'h02C;
  localparam offset_t OFFSET_TARGET_DEV = 15'h030;
  localparam offset_t OFFSET_DEFAULT_FREQ = 15'h034;
  localparam offset_t OFFSET_OUT_SHIFT = 15'h038;
  localparam offset_t OFFSET_OUT_OFFSET = 15'h03C;
  localparam offset_t OFFSET_FILL_VALUE = 15'h040;
  localparam offset_t OFFSET_FRAME_BASE = 15'h044;
  localparam offset_t OFFSET_IMAGE_BASE = 15'h048;
  localparam offset_t OFFSET_MAP_BASE = 15'h04C;
  localparam offset_t OFFSET_KERNEL_BASE = 15'h050;
  localparam offset_t OFFSET_MODE = 15'h054;
  localparam offset_t OFFSET_ODD_BASE = 15'h058;
  localparam offset_t OFFSET_ODD_SHIFT = 15'h05C;
  localparam offset_t OFFSET_ODD_KERNEL_BASE = 15'h060;
  localparam offset_t OFFSET_THIN_CTRL = 15'h064;
  localparam offset_t OFFSET_BIN_BASE = 15'h068;
  localparam offset_t OFFSET_SKEL_BASE = 15'h06C;
  localparam offset_t OFFSET_THIN_STATUS = 15'h070;
  localparam offset_t OFFSET_LOAD_WAITS = 15'h0A0;
  localparam offset_t OFFSET_CYCLES_PASS4 = 15'h0A4;
  localparam offset_t OFFSET_ENABLES_TREE = 15'h0E8;
  localparam offset_t OFFSET_ENABLES_NORM = 15'h0EC;
  localparam offset_t OFFSET_ENABLES_THIN = 15'h0F0;

  // Counter and window regions
  localparam int CYCLE_COUNTERS = 8;
  localparam int ENABLE_COUNTERS = UNIT_COUNT + 2;
  localparam int COUNTER_WIDTH = 32;
  localparam offset_t CYCLE_BASE = 15'h080;
  localparam offset_t ENABLE_BASE = 15'h0C0;
  localparam int ENABLE_TREE = (int'(OFFSET_ENABLES_TREE) - int'(ENABLE_BASE)) >> 2;
  localparam int ENABLE_NORM = (int'(OFFSET_ENABLES_NORM) - int'(ENABLE_BASE)) >> 2;
  localparam int ENABLE_THIN = (int'(OFFSET_ENABLES_THIN) - int'(ENABLE_BASE)) >> 2;
  localparam offset_t EVEN_WINDOW_BASE = 15'h2000;
  localparam offset_t ODD_WINDOW_BASE = 15'h4000;
  localparam int WINDOW_OFFSET_WIDTH = 14;
  localparam logic [WINDOW_OFFSET_WIDTH-1:0] WINDOW_BYTES = 14'h1900;
  localparam int WINDOW_LANES = KSRAM_DATA_WIDTH / APB_DATA_WIDTH;
  localparam logic [WINDOW_WORD_WIDTH-1:0] ODD_WINDOW_FIRST = WINDOW_WORD_WIDTH'(
      ODD_FIRST_WORD * WINDOW_LANES);

  // Register values and fields
  localparam logic [APB_DATA_WIDTH-1:0] ID_VALUE = 32'h4E47_4233;
  localparam int COMMAND_WIDTH = 4;
  localparam logic [COMMAND_WIDTH-1:0] COMMAND_START = 4'b0001;
  localparam logic [COMMAND_WIDTH-1:0] COMMAND_ABORT = 4'b0010;
  localparam logic [COMMAND_WIDTH-1:0] COMMAND_KLOAD = 4'b0100;
  localparam logic [COMMAND_WIDTH-1:0] COMMAND_KLOAD_ODD = 4'b1000;
  localparam int IRQ_WIDTH = 4;
  localparam int IRQ_DONE_BIT = 0;
  localparam int IRQ_ERROR_BIT = 1;
  localparam int IRQ_ABORTED_BIT = 2;
  localparam int IRQ_KLOAD_DONE_BIT = 3;
  localparam int STATUS_BUSY_BIT = 0;
  localparam int STATUS_KLOAD_BUSY_BIT = 1;
  localparam int STATUS_KVALID_BIT = 2;
  localparam int STATUS_STOPPED_BIT = 3;
  localparam int STATUS_PHASE_SHIFT = 4;
  localparam int STATUS_KVALID_ODD_BIT = 8;
  localparam int KVALID_EVEN_BIT = 0;
  localparam int KVALID_ODD_BIT = 1;
  localparam int MODE_BLEND_BIT = 0;
  localparam int MODE_QUAD_BIT = 1;
  localparam int MODE_THIN_BIT = 2;
  localparam int MODE_WIDTH = 3;
  localparam int THIN_CTRL_THRESHOLD_SHIFT = 0;
  localparam int THIN_CTRL_POLARITY_BIT = 8;
  localparam int THIN_CTRL_MAX_ITER_SHIFT = 16;
  localparam int THIN_STATUS_ITERATIONS_SHIFT = 0;
  localparam int THIN_STATUS_CONVERGED_BIT = 8;
  localparam int OVERFLOW_BIT = 8;

  // Register state
  job_config_t                            config_r;
  job_config_t                            shadow_r;
  logic        [      AXI_ADDR_WIDTH-1:0] kernel_base_r;
  logic        [      AXI_ADDR_WIDTH-1:0] odd_kernel_base_r;
  logic        [           IRQ_WIDTH-1:0] irq_status_r;
  logic        [           IRQ_WIDTH-1:0] irq_enable_r;
  logic                                   irq_r;
  logic        [         KERNEL_SETS-1:0] kvalid_r;
  logic                                   kload_odd_r;
  cause_e                                 error_cause_r;
  logic                                   error_overflow_r;
  logic        [      AXI_ADDR_WIDTH-1:0] error_address_r;
  logic        [       COUNTER_WIDTH-1:0] cycle_count_r         [ CYCLE_COUNTERS];
  logic        [       COUNTER_WIDTH-1:0] enable_count_r        [ENABLE_COUNTERS];
  logic        [       COUNTER_WIDTH-1:0] load_wait_count_r;
  logic        [       COUNTER_WIDTH-1:0] pass4_count_r;
  logic        [THIN_ITERATION_WIDTH-1:0] thin_iterations_r;
  logic                                   thin_converged_r;
  logic                                   window_valid_r;
  logic                                   window_pending_r;
  logic                                   window_write_r;
  logic        [   WINDOW_WORD_WIDTH-1:0] window_address_r;
  logic        [      APB_DATA_WIDTH-1:0] window_write_data_r;
  logic        [                     3:0] window_write_strobe_r;

  // Access decode
  offset_t                                offset;
  logic                                   unused_byte_address;
  logic                                   access;
  logic                                   write_access;
  logic                                   commands_allowed;
  logic        [       COMMAND_WIDTH-1:0] command;
  logic                                   ctrl_write;
  logic                                   command_error;
  logic                                   kvalid_error;
  logic                                   kvalid_write;
  logic        [         KERNEL_SETS-1:0] kload_accept;
  logic        [         KERNEL_SETS-1:0] kload_success;
  logic        [      APB_DATA_WIDTH-1:0] read_data;
  logic        [      APB_DATA_WIDTH-1:0] thin_ctrl;
  logic        [      APB_DATA_WIDTH-1:0] thin_ctrl_written;
  logic        [           IRQ_WIDTH-1:0] irq_set;
  logic        [           IRQ_WIDTH-1:0] irq_clear;
  logic                                   log_clear;
  logic        [      CYCLE_COUNTERS-1:0] cycle_events;
  logic        [     ENABLE_COUNTERS-1:0] enable_events;

  // Window decode
  logic                                   even_window_space;
  logic                                   odd_window_space;
  logic                                   window_space;
  logic        [ WINDOW_OFFSET_WIDTH-1:0] window_offset;
  logic                                   window_hit;
  logic                                   range_error;
  logic        [   WINDOW_WORD_WIDTH-1:0] window_first_word;
  logic                                   window_first;
  logic                                   window_issue;
  logic                                   window_error;
  logic                                   window_wait;

  // Merge a write into a register by byte strobes
  function automatic logic [APB_DATA_WIDTH-1:0] merge_write(
      input logic [APB_DATA_WIDTH-1:0] old_value, input logic [APB_DATA_WIDTH-1:0] write_data,
      input logic [3:0] strobe);
    logic [APB_DATA_WIDTH-1:0] byte_mask;
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{strobe[lane]}};
    end
    return (old_value & ~byte_mask) | (write_data & byte_mask);
  endfunction

  // Decode the access phase, ignoring the byte address bits
  assign offset = {i_paddr[APB_ADDR_WIDTH-1:2], 2'b00};
  assign unused_byte_address = ^i_paddr[1:0];
  assign access = i_psel & i_penable;
  assign write_access = access & i_pwrite & i_rst_n;
  assign commands_allowed = !i_busy && !i_kload_busy && !i_stopped;

  // Check commands
  assign command = i_pwdata[COMMAND_WIDTH-1:0] & {COMMAND_WIDTH{i_pstrb[0]}};
  assign ctrl_write = write_access && offset == OFFSET_CTRL;
  assign o_start = ctrl_write && command == COMMAND_START && commands_allowed;
  assign o_abort = ctrl_write && command == COMMAND_ABORT;
  assign o_kload = ctrl_write && command == COMMAND_KLOAD && commands_allowed && !SENSOR_BUILD;
  assign o_kload_odd = ctrl_write && command == COMMAND_KLOAD_ODD && commands_allowed &&
      !SENSOR_BUILD;

  always_comb begin
    command_error = 1'b0;
    if (ctrl_write) begin
      if ($countones(command) > 1) begin
        command_error = 1'b1;
      end else if (command == COMMAND_START) begin
        command_error = !commands_allowed;
      end else if (command == COMMAND_KLOAD || command == COMMAND_KLOAD_ODD) begin
        command_error = !commands_allowed || SENSOR_BUILD;
      end
    end
  end

  assign kvalid_error = write_access && offset == OFFSET_KVALID && !commands_allowed;
  assign kvalid_write = write_access && offset == OFFSET_KVALID && commands_allowed && i_pstrb[0];

  // Decode the kernel windows
  // The even space ends in unmapped addresses up to 0x3FFF, while the rest of the odd space is
  // refused, because with a 14-bit interconnect those addresses were aliases of the registers.
  assign even_window_space = offset[APB_ADDR_WIDTH-1-:2] == EVEN_WINDOW_BASE[APB_ADDR_WIDTH-1-:2];
  assign odd_window_space = offset[APB_ADDR_WIDTH-1] == ODD_WINDOW_BASE[APB_ADDR_WIDTH-1];
  assign window_space = even_window_space || odd_window_space;
  assign window_offset = odd_window_space ? WINDOW_OFFSET_WIDTH'(offset - ODD_WINDOW_BASE) :
      WINDOW_OFFSET_WIDTH'(offset - EVEN_WINDOW_BASE);
  assign window_hit = window_space && window_offset < WINDOW_BYTES;
  assign window_first_word = odd_window_space ? ODD_WINDOW_FIRST : '0;
  assign window_first = access && i_rst_n && window_hit && !window_pending_r;
  assign window_issue = window_first && SENSOR_BUILD && commands_allowed;
  assign window_error = window_first && !(SENSOR_BUILD && commands_allowed);
  assign window_wait = window_issue || (window_pending_r && !i_window_done);
  assign range_error = access && i_rst_n && odd_window_space && !window_hit;

  // Answer the access
  assign o_pready = i_rst_n && !window_wait;
  assign o_pslverr = i_rst_n && (command_error || kvalid_error || window_error || range_error);
  assign o_prdata = read_data;

  // Place the THIN_CTRL fields and merge a write into them
  always_comb begin
    thin_ctrl = '0;
    thin_ctrl[THIN_CTRL_THRESHOLD_SHIFT+:PIXEL_WIDTH] = config_r.thin_threshold;
    thin_ctrl[THIN_CTRL_POLARITY_BIT] = config_r.thin_polarity;
    thin_ctrl[THIN_CTRL_MAX_ITER_SHIFT+:THIN_ITERATION_WIDTH] = config_r.thin_max_iterations;
  end

  assign thin_ctrl_written = merge_write(thin_ctrl, i_pwdata, i_pstrb);

  // Select read data
  always_comb begin
    read_data = '0;
    if (window_space) begin
      if (window_pending_r) begin
        read_data = i_window_read_data;
      end
    end else if (offset[APB_ADDR_WIDTH-1:5] == CYCLE_BASE[APB_ADDR_WIDTH-1:5]) begin
      read_data = cycle_count_r[offset[4:2]];
    end else if (offset[APB_ADDR_WIDTH-1:6] == ENABLE_BASE[APB_ADDR_WIDTH-1:6]) begin
      if (32'(offset[5:2]) < ENABLE_COUNTERS) begin
        read_data = enable_count_r[offset[5:2]];
      end
    end else begin
      case (offset)
        OFFSET_ID: read_data = ID_VALUE;
        OFFSET_STATUS: begin
          read_data[STATUS_BUSY_BIT] = i_busy;
          read_data[STATUS_KLOAD_BUSY_BIT] = i_kload_busy;
          read_data[STATUS_KVALID_BIT] = kvalid_r[KVALID_EVEN_BIT];
          read_data[STATUS_STOPPED_BIT] = i_stopped;
          read_data[STATUS_PHASE_SHIFT+:$bits(phase_e)] = i_phase;
          read_data[STATUS_KVALID_ODD_BIT] = kvalid_r[KVALID_ODD_BIT];
        end
        OFFSET_IRQ_STATUS: read_data[IRQ_WIDTH-1:0] = irq_status_r;
        OFFSET_IRQ_ENABLE: read_data[IRQ_WIDTH-1:0] = irq_enable_r;
        OFFSET_KVALID: read_data[KERNEL_SETS-1:0] = kvalid_r;
        OFFSET_ERR_CAUSE: begin
          read_data[3:0] = error_cause_r;
          read_data[OVERFLOW_BIT] = error_overflow_r;
        end
        OFFSET_ERR_ADDR: read_data = error_address_r;
        OFFSET_WIDTH: read_data[SIZE_WIDTH-1:0] = config_r.width;
        OFFSET_HEIGHT: read_data[SIZE_WIDTH-1:0] = config_r.height;
        OFFSET_VAR_THRESHOLD: read_data[15:0] = config_r.variance_threshold;
        OFFSET_COH_THRESHOLD: read_data[COHERENCE_WIDTH-1:0] = config_r.coherence_threshold;
        OFFSET_TARGET_DEV: read_data[7:0] = config_r.target_deviation;
        OFFSET_DEFAULT_FREQ: read_data[FREQ_BIN_WIDTH-1:0] = config_r.default_frequency;
        OFFSET_OUT_SHIFT: read_data[SHIFT_FIELD_WIDTH-1:0] = config_r.output_shift;
        OFFSET_OUT_OFFSET: read_data[7:0] = config_r.output_offset;
        OFFSET_FILL_VALUE: read_data[7:0] = config_r.fill_value;
        OFFSET_FRAME_BASE: read_data = config_r.frame_base;
        OFFSET_IMAGE_BASE: read_data = config_r.image_base;
        OFFSET_MAP_BASE: read_data = config_r.map_base;
        OFFSET_KERNEL_BASE: read_data = kernel_base_r;
        OFFSET_MODE: begin
          read_data[MODE_BLEND_BIT] = config_r.blend;
          read_data[MODE_QUAD_BIT]  = config_r.quad;
          read_data[MODE_THIN_BIT]  = config_r.thin;
        end
        OFFSET_ODD_BASE: read_data = config_r.odd_base;
        OFFSET_ODD_SHIFT: read_data[SHIFT_FIELD_WIDTH-1:0] = config_r.odd_shift;
        OFFSET_ODD_KERNEL_BASE: read_data = odd_kernel_base_r;
        OFFSET_THIN_CTRL: read_data = thin_ctrl;
        OFFSET_BIN_BASE: read_data = config_r.bin_base;
        OFFSET_SKEL_BASE: read_data = config_r.skel_base;
        OFFSET_THIN_STATUS: begin
          read_data[THIN_STATUS_ITERATIONS_SHIFT+:THIN_ITERATION_WIDTH] = thin_iterations_r;
          read_data[THIN_STATUS_CONVERGED_BIT] = thin_converged_r;
        end
        OFFSET_LOAD_WAITS: read_data = load_wait_count_r;
        OFFSET_CYCLES_PASS4: read_data = pass4_count_r;
        default: read_data = '0;
      endcase
    end
  end

  // Write configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      config_r          <= '0;
      kernel_base_r     <= '0;
      odd_kernel_base_r <= '0;
      irq_enable_r      <= '0;
    end else if (write_access) begin
      case (offset)
        OFFSET_IRQ_ENABLE: begin
          irq_enable_r <= IRQ_WIDTH'(merge_write(32'(irq_enable_r), i_pwdata, i_pstrb));
        end
        OFFSET_WIDTH: begin
          config_r.width <= SIZE_WIDTH'(merge_write(32'(config_r.width), i_pwdata, i_pstrb));
        end
        OFFSET_HEIGHT: begin
          config_r.height <= SIZE_WIDTH'(merge_write(32'(config_r.height), i_pwdata, i_pstrb));
        end
        OFFSET_VAR_THRESHOLD: begin
          config_r.variance_threshold <=
              16'(merge_write(32'(config_r.variance_threshold), i_pwdata, i_pstrb));
        end
        OFFSET_COH_THRESHOLD: begin
          config_r.coherence_threshold <=
              COHERENCE_WIDTH'(merge_write(32'(config_r.coherence_threshold), i_pwdata, i_pstrb));
        end
        OFFSET_TARGET_DEV: begin
          config_r.target_deviation <=
              8'(merge_write(32'(config_r.target_deviation), i_pwdata, i_pstrb));
        end
        OFFSET_DEFAULT_FREQ: begin
          config_r.default_frequency <=
              FREQ_BIN_WIDTH'(merge_write(32'(config_r.default_frequency), i_pwdata, i_pstrb));
        end
        OFFSET_OUT_SHIFT: begin
          config_r.output_shift <=
              SHIFT_FIELD_WIDTH'(merge_write(32'(config_r.output_shift), i_pwdata, i_pstrb));
        end
        OFFSET_OUT_OFFSET: begin
          config_r.output_offset <= 8'(merge_write(32'(config_r.output_offset), i_pwdata, i_pstrb));
        end
        OFFSET_FILL_VALUE: begin
          config_r.fill_value <= 8'(merge_write(32'(config_r.fill_value), i_pwdata, i_pstrb));
        end
        OFFSET_FRAME_BASE: begin
          if (!SENSOR_BUILD) begin
            config_r.frame_base <= merge_write(config_r.frame_base, i_pwdata, i_pstrb);
          end
        end
        OFFSET_IMAGE_BASE: begin
          config_r.image_base <= merge_write(config_r.image_base, i_pwdata, i_pstrb);
        end
        OFFSET_MAP_BASE: begin
          config_r.map_base <= merge_write(config_r.map_base, i_pwdata, i_pstrb);
        end
        OFFSET_KERNEL_BASE: begin
          if (!SENSOR_BUILD) begin
            kernel_base_r <= merge_write(kernel_base_r, i_pwdata, i_pstrb);
          end
        end
        OFFSET_MODE: begin
          {config_r.thin, config_r.quad, config_r.blend} <= MODE_WIDTH'(
              merge_write(32'({config_r.thin, config_r.quad, config_r.blend}), i_pwdata, i_pstrb));
        end
        OFFSET_ODD_BASE: begin
          config_r.odd_base <= merge_write(config_r.odd_base, i_pwdata, i_pstrb);
        end
        OFFSET_ODD_SHIFT: begin
          config_r.odd_shift <=
              SHIFT_FIELD_WIDTH'(merge_write(32'(config_r.odd_shift), i_pwdata, i_pstrb));
        end
        OFFSET_ODD_KERNEL_BASE: begin
          if (!SENSOR_BUILD) begin
            odd_kernel_base_r <= merge_write(odd_kernel_base_r, i_pwdata, i_pstrb);
          end
        end
        OFFSET_THIN_CTRL: begin
          config_r.thin_threshold <= thin_ctrl_written[THIN_CTRL_THRESHOLD_SHIFT+:PIXEL_WIDTH];
          config_r.thin_polarity <= thin_ctrl_written[THIN_CTRL_POLARITY_BIT];
          config_r.thin_max_iterations <=
              thin_ctrl_written[THIN_CTRL_MAX_ITER_SHIFT+:THIN_ITERATION_WIDTH];
        end
        OFFSET_BIN_BASE: begin
          config_r.bin_base <= merge_write(config_r.bin_base, i_pwdata, i_pstrb);
        end
        OFFSET_SKEL_BASE: begin
          config_r.skel_base <= merge_write(config_r.skel_base, i_pwdata, i_pstrb);
        end
        default: ;
      endcase
    end
  end

  // Copy the shadow at start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
    end else if (o_start) begin
      shadow_r <= config_r;
    end
  end

  // Update interrupt status
  assign irq_set[IRQ_DONE_BIT] = i_job_done;
  assign irq_set[IRQ_ERROR_BIT] = i_job_error || (i_kload_done && !i_kload_ok);
  assign irq_set[IRQ_ABORTED_BIT] = i_job_aborted;
  assign irq_set[IRQ_KLOAD_DONE_BIT] = i_kload_done;
  assign irq_clear = (write_access && offset == OFFSET_IRQ_STATUS && i_pstrb[0]) ?
      i_pwdata[IRQ_WIDTH-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      irq_r        <= |(irq_status_r & irq_enable_r);
    end
  end

  // Remember the set of the running load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kload_odd_r <= 1'b0;
    end else if (o_kload || o_kload_odd) begin
      kload_odd_r <= o_kload_odd;
    end
  end

  // Update kernels valid, one bit per set
  assign kload_accept[KVALID_EVEN_BIT]  = o_kload;
  assign kload_accept[KVALID_ODD_BIT]   = o_kload_odd;
  assign kload_success[KVALID_EVEN_BIT] = i_kload_done && i_kload_ok && !kload_odd_r;
  assign kload_success[KVALID_ODD_BIT]  = i_kload_done && i_kload_ok && kload_odd_r;

  always_ff @(posedge i_clk) begin
    for (int set = 0; set < KERNEL_SETS; set++) begin
      if (!i_rst_n) begin
        kvalid_r[set] <= 1'b0;
      end else if (kload_accept[set]) begin
        kvalid_r[set] <= 1'b0;
      end else if (kload_success[set]) begin
        kvalid_r[set] <= 1'b1;
      end else if (kvalid_write) begin
        kvalid_r[set] <= i_pwdata[set];
      end
    end
  end

  // Log the first error
  assign log_clear = write_access && offset == OFFSET_ERR_CAUSE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_cause_r    <= CAUSE_NONE;
      error_overflow_r <= 1'b0;
      error_address_r  <= '0;
    end else begin
      if (log_clear) begin
        error_cause_r    <= CAUSE_NONE;
        error_overflow_r <= 1'b0;
        error_address_r  <= '0;
      end
      if (i_error_valid) begin
        if (log_clear || error_cause_r == CAUSE_NONE) begin
          error_cause_r   <= i_error.cause;
          error_address_r <= i_error.address;
        end else begin
          error_overflow_r <= 1'b1;
        end
      end
    end
  end

  // Count phase cycles
  assign cycle_events[0] = 1'b1;
  assign cycle_events[1] = i_phase == PHASE_FILL;
  assign cycle_events[2] = i_phase == PHASE_PASS1;
  assign cycle_events[3] = i_phase == PHASE_FIELD;
  assign cycle_events[4] = i_phase == PHASE_PASS2;
  assign cycle_events[5] = i_phase == PHASE_FILLIN;
  assign cycle_events[6] = i_phase == PHASE_PASS3;
  assign cycle_events[7] = i_phase == PHASE_DRAIN || i_phase == PHASE_ABORT;

  // Order the enable counters by offset, the thinning unit after the gabor gates
  assign enable_events[UNIT_THIN-1:0] = i_unit_enables[UNIT_THIN-1:0];
  assign enable_events[ENABLE_TREE] = i_tree_enable;
  assign enable_events[ENABLE_NORM] = i_norm_enable;
  assign enable_events[ENABLE_THIN] = i_unit_enables[UNIT_THIN];

  always_ff @(posedge i_clk) begin
    for (int counter = 0; counter < CYCLE_COUNTERS; counter++) begin
      if (!i_rst_n || o_start) begin
        cycle_count_r[counter] <= '0;
      end else if (i_busy && cycle_events[counter]) begin
        cycle_count_r[counter] <= cycle_count_r[counter] + 1'b1;
      end
    end
  end

  // Count clock enables
  always_ff @(posedge i_clk) begin
    for (int counter = 0; counter < ENABLE_COUNTERS; counter++) begin
      if (!i_rst_n || o_start) begin
        enable_count_r[counter] <= '0;
      end else if (i_busy && enable_events[counter]) begin
        enable_count_r[counter] <= enable_count_r[counter] + 1'b1;
      end
    end
  end

  // Count pass 3 cycles waiting for a coefficient load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_start) begin
      load_wait_count_r <= '0;
    end else if (i_busy && i_load_wait) begin
      load_wait_count_r <= load_wait_count_r + 1'b1;
    end
  end

  // Count pass 4 cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_start) begin
      pass4_count_r <= '0;
    end else if (i_busy && i_phase == PHASE_PASS4) begin
      pass4_count_r <= pass4_count_r + 1'b1;
    end
  end

  // Clear the thinning status at a THIN start and keep the status of a finished pass 4
  // A status that meets the first abort drain cycle is dropped, because the job left pass 4
  // before its last pass ended.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (o_start && config_r.thin)) begin
      thin_iterations_r <= '0;
      thin_converged_r  <= 1'b0;
    end else if (i_thin_status_valid && i_phase == PHASE_PASS4) begin
      thin_iterations_r <= i_thin_iterations;
      thin_converged_r  <= i_thin_converged;
    end
  end

  // Issue window accesses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_valid_r   <= 1'b0;
      window_pending_r <= 1'b0;
    end else begin
      window_valid_r <= window_issue;
      if (window_issue) begin
        window_pending_r <= 1'b1;
      end else if (i_window_done) begin
        window_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (window_issue) begin
      window_write_r        <= i_pwrite;
      window_address_r      <= WINDOW_WORD_WIDTH'(window_offset >> 2) + window_first_word;
      window_write_data_r   <= i_pwdata;
      window_write_strobe_r <= i_pwrite ? i_pstrb : 4'b0000;
    end
  end

  // Drive outputs
  assign o_irq = irq_r;
  assign o_config = shadow_r;
  assign o_kernel_base = kernel_base_r;
  assign o_odd_kernel_base = odd_kernel_base_r;
  assign o_kernels_valid = kvalid_r[KVALID_EVEN_BIT];
  assign o_odd_kernels_valid = kvalid_r[KVALID_ODD_BIT];

  // Mark the window active from the first access cycle, so a power request decided in that cycle
  // is denied.
  assign o_window_active = window_issue || window_pending_r;

  assign o_status_pending = |irq_status_r || error_cause_r != CAUSE_NONE;
  assign o_apb_access = i_psel;
  assign o_window_valid = window_valid_r;
  assign o_window_write = window_write_r;
  assign o_window_address = window_address_r;
  assign o_window_write_data = window_write_data_r;
  assign o_window_write_strobe = window_write_strobe_r;

`ifndef SYNTHESIS
  // Check one job end at a time
  logic [3:0] check_ends;
  assign check_ends = {i_job_done, i_job_error, i_job_aborted, i_kload_done};

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(check_ends))
  else $error("ngb_csr: more than one end event");

  // Check commands only when idle
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_start || o_kload || o_kload_odd) |-> (!i_busy && !i_kload_busy && !i_stopped))
  else $error("ngb_csr: command accepted while busy or stopped");

  // Check one command at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_start, o_abort, o_kload, o_kload_odd}
  ))
  else $error("ngb_csr: more than one command");

  // Check no kernel load in the sensor build
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(SENSOR_BUILD && (o_kload || o_kload_odd)))
  else $error("ngb_csr: kernel load in the sensor build");

  // Check a load leaves the other set alone
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_kload_busy && !kload_odd_r) |=> $stable(
      kvalid_r[KVALID_ODD_BIT]
  ))
  else $error("ngb_csr: even kernel load changed KVALID.ODD");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_kload_busy && kload_odd_r) |=> $stable(
      kvalid_r[KVALID_EVEN_BIT]
  ))
  else $error("ngb_csr: odd kernel load changed KVALID.EVEN");

  // Check window addresses stay inside the kernel SRAM
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_window_valid |-> 32'(o_window_address) < KSRAM_DEPTH * WINDOW_LANES)
  else $error("ngb_csr: window address past the kernel SRAM");

  // Check each window reaches the words of its own kernel set
  logic [WINDOW_WORD_WIDTH-1:0] check_window_address;

  assign check_window_address = WINDOW_WORD_WIDTH'(window_offset >> 2) + window_first_word;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   window_issue |->
                   (odd_window_space == (check_window_address >= ODD_WINDOW_FIRST)))
  else $error("ngb_csr: window access at 0x%04h reaches the other kernel set", offset);

  // Check a refused access past the odd window changes nothing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   range_error |-> o_pready && o_pslverr && !window_issue && !ctrl_write &&
                   !kvalid_write && !log_clear && (irq_clear == '0))
  else $error("ngb_csr: access at 0x%04h past the odd window took effect", offset);

  logic [$bits(job_config_t)+2*AXI_ADDR_WIDTH+IRQ_WIDTH-1:0] check_registers;

  assign check_registers = {config_r, kernel_base_r, odd_kernel_base_r, irq_enable_r};

  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_error |=> $stable(check_registers))
  else $error("ngb_csr: access past the odd window changed a register");

  // Check the thinning status arrives in pass 4 of a THIN job, or as it is aborted
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_thin_status_valid |->
                   (shadow_r.thin && i_phase inside {PHASE_PASS4, PHASE_ABORT}))
  else $error("ngb_csr: thinning status outside pass 4 of a THIN job");

  // Check the enable counters fill their region in offset order
  initial begin
    assert (ENABLE_TREE == int'(UNIT_THIN) && ENABLE_NORM == int'(UNIT_THIN) + 1
            && ENABLE_THIN == ENABLE_COUNTERS - 1)
    else $error("ngb_csr: enable counter offsets out of order");
  end

  // Check error reports carry a cause
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_error_valid |-> i_error.cause != CAUSE_NONE)
  else $error("ngb_csr: error report without cause");

  // Check window pulse and done
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_window_valid |-> window_pending_r)
  else $error("ngb_csr: window valid without pending access");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_done |-> window_pending_r)
  else $error("ngb_csr: window done without pending access");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_pending_r |-> access)
  else $error("ngb_csr: APB access left during a window access");

  // Check no window access in the memory build
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_window_active && !SENSOR_BUILD))
  else $error("ngb_csr: window access in the memory build");

  // Check ready low in reset
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready)
  else $error("ngb_csr: ready high in reset");

  // Check error only with ready
  assert property (@(posedge i_clk) o_pslverr |-> o_pready)
  else $error("ngb_csr: error without ready");
`endif

endmodule
