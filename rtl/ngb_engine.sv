// Ningbo-GFB engine
module ngb_engine
  import ngb_pkg::*;
#(
    parameter bit SENSOR_BUILD = 1'b0
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // APB4 slave
    input  logic                                 i_psel,
    input  logic                                 i_penable,
    input  logic                                 i_pwrite,
    input  logic          [  APB_ADDR_WIDTH-1:0] i_paddr,
    input  logic          [  APB_DATA_WIDTH-1:0] i_pwdata,
    input  logic          [                 3:0] i_pstrb,
    output logic          [  APB_DATA_WIDTH-1:0] o_prdata,
    output logic                                 o_pready,
    output logic                                 o_pslverr,
    // AXI4 write master
    output logic          [    AXI_ID_WIDTH-1:0] o_awid,
    output logic          [  AXI_ADDR_WIDTH-1:0] o_awaddr,
    output logic          [   AXI_LEN_WIDTH-1:0] o_awlen,
    output logic          [                 2:0] o_awsize,
    output logic          [                 1:0] o_awburst,
    output logic          [                 3:0] o_awcache,
    output logic          [                 2:0] o_awprot,
    output logic                                 o_awvalid,
    input  logic                                 i_awready,
    output logic          [  AXI_DATA_WIDTH-1:0] o_wdata,
    output logic          [  AXI_STRB_WIDTH-1:0] o_wstrb,
    output logic                                 o_wlast,
    output logic                                 o_wvalid,
    input  logic                                 i_wready,
    input  logic          [    AXI_ID_WIDTH-1:0] i_bid,
    input  logic          [                 1:0] i_bresp,
    input  logic                                 i_bvalid,
    output logic                                 o_bready,
    // Interrupt and Q-channel
    output logic                                 o_irq,
    input  logic                                 i_qreqn,
    output logic                                 o_qacceptn,
    output logic                                 o_qdeny,
    output logic                                 o_qactive,
    // Front end, on its own gated clock
    output logic                                 o_fill_clk,
    output logic                                 o_fill_start,
    output logic                                 o_fill_kload_start,
    output logic                                 o_fill_kload_odd,
    output logic                                 o_fill_abort,
    output job_config_t                          o_fill_config,
    output logic          [  AXI_ADDR_WIDTH-1:0] o_kernel_base,
    input  logic                                 i_fill_busy,
    input  logic                                 i_fill_error_valid,
    input  error_report_t                        i_fill_error,
    input  logic                                 i_fbuf_write_valid,
    input  logic          [       ROW_WIDTH-1:0] i_fbuf_write_row,
    input  logic          [  COL_WORD_WIDTH-1:0] i_fbuf_write_col_word,
    input  logic          [ FBUF_DATA_WIDTH-1:0] i_fbuf_write_data,
    input  logic                                 i_kernel_write_valid,
    input  logic          [KSRAM_ADDR_WIDTH-1:0] i_kernel_write_address,
    input  logic          [KSRAM_DATA_WIDTH-1:0] i_kernel_write_data
);

  // Sequencer and register block
  job_config_t                                                    config_shadow;
  phase_e                                                         phase;
  logic                                                           start_command;
  logic                                                           abort_command;
  logic                                                           kload_command;
  logic                                                           kload_odd_command;
  logic           [      AXI_ADDR_WIDTH-1:0]                      kernel_base;
  logic           [      AXI_ADDR_WIDTH-1:0]                      odd_kernel_base;
  logic                                                           kernels_valid;
  logic                                                           odd_kernels_valid;
  logic                                                           window_active;
  logic                                                           status_pending;
  logic                                                           apb_access;
  logic                                                           job_busy;
  logic                                                           kload_busy;
  logic                                                           stopped;
  logic                                                           job_done;
  logic                                                           job_error;
  logic                                                           job_aborted;
  logic                                                           kload_done;
  logic                                                           kload_ok;
  logic                                                           error_valid;
  error_report_t                                                  error_report;
  logic           [          UNIT_COUNT-1:0]                      unit_enables;
  logic           [          UNIT_COUNT-1:0]                      unit_clocks;
  logic                                                           qreqn_sync;
  logic                                                           unit_abort;

  // Unit control
  logic                                                           grad_start;
  logic                                                           grad_busy;
  logic                                                           orient_start;
  logic                                                           orient_busy;
  logic                                                           segm_start;
  logic                                                           segm_busy;
  logic                                                           freq_start;
  logic                                                           freq_busy;
  logic                                                           freq_fill_in;
  logic                                                           kbank_start;
  logic                                                           gabor_start;
  logic                                                           gabor_busy;
  logic                                                           wdma_start;
  logic                                                           wdma_map_start;
  logic                                                           wdma_busy;
  logic                                                           wdma_error_valid;
  error_report_t                                                  wdma_error;
  logic                                                           thin_pass3_start;
  logic                                                           thin_start;
  logic                                                           thin_busy;

  // Thinning status and bit images
  logic                                                           thin_status_valid;
  logic           [THIN_ITERATION_WIDTH-1:0]                      thin_iterations;
  logic                                                           thin_converged;
  logic                                                           bin_valid;
  logic           [     THIN_WORD_WIDTH-1:0]                      bin_data;
  logic                                                           bin_ready;
  logic                                                           skel_valid;
  logic           [     THIN_WORD_WIDTH-1:0]                      skel_data;
  logic                                                           skel_ready;

  // Kernel window
  logic                                                           window_valid;
  logic                                                           window_write;
  logic           [   WINDOW_WORD_WIDTH-1:0]                      window_address;
  logic           [      APB_DATA_WIDTH-1:0]                      window_write_data;
  logic           [                     3:0]                      window_write_strobe;
  logic                                                           window_done;
  logic           [      APB_DATA_WIDTH-1:0]                      window_read_data;

  // Frame-buffer ports
  logic                                                           tile_valid;
  tile_request_t                                                  tile_request;
  logic                                                           tile_response_valid;
  logic           [          FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] tile_data;
  logic                                                           grad_tile_valid;
  tile_request_t                                                  grad_tile_request;
  logic                                                           gabor_tile_valid;
  tile_request_t                                                  gabor_tile_request;
  logic                                                           fbuf_write_valid;
  logic           [           ROW_WIDTH-1:0]                      fbuf_write_row;
  logic           [      COL_WORD_WIDTH-1:0]                      fbuf_write_col_word;
  logic           [     FBUF_DATA_WIDTH-1:0]                      fbuf_write_data;
  logic                                                           gabor_write_valid;
  logic           [           ROW_WIDTH-1:0]                      gabor_write_row;
  logic           [      COL_WORD_WIDTH-1:0]                      gabor_write_col_word;
  logic           [     FBUF_DATA_WIDTH-1:0]                      gabor_write_data;
  logic                                                           gather_valid;
  gather_sample_t [      GATHER_SAMPLES-1:0]                      gather_samples;
  logic           [    GATHER_TAG_WIDTH-1:0]                      gather_tag;
  logic                                                           gather_ready;
  logic                                                           gather_response_valid;
  logic           [      GATHER_SAMPLES-1:0][    PIXEL_WIDTH-1:0] gather_pixels;
  logic           [    GATHER_TAG_WIDTH-1:0]                      gather_response_tag;

  // Pass 1 streams
  logic                                                           sums_valid;
  block_sums_t                                                    sums;
  logic                                                           orient_sums_ready;
  logic                                                           segm_sums_ready;
  logic                                                           coherence_valid;
  logic           [     COHERENCE_WIDTH-1:0]                      coherence;
  logic                                                           coherence_ready;

  // Block-map clients
  logic           [        BMAP_CLIENTS-1:0]                      bmap_valid;
  bmap_request_t  [        BMAP_CLIENTS-1:0]                      bmap_request;
  logic           [        BMAP_CLIENTS-1:0]                      bmap_grant;
  logic           [        BMAP_CLIENTS-1:0]                      bmap_read_valid;
  logic           [        RECORD_WIDTH-1:0]                      bmap_read_data;

  // Kernel selection and output bytes
  logic                                                           next_valid;
  logic           [  KERNEL_INDEX_WIDTH-1:0]                      next_kernel;
  logic           [     TRANSFORM_WIDTH-1:0]                      next_transform;
  logic                                                           next_ready;
  logic                                                           next_loaded;
  logic                                                           advance;
  logic signed    [          COEF_COUNT-1:0][     COEF_WIDTH-1:0] coefficients;
  logic                                                           pixel_valid;
  logic           [         PIXEL_WIDTH-1:0]                      pixel;
  logic                                                           pixel_foreground;
  logic                                                           credit_return;
  logic                                                           odd_valid;
  logic           [         PIXEL_WIDTH-1:0]                      odd_pixel;
  logic                                                           odd_credit_return;
  logic                                                           pool_read_odd;
  logic                                                           tree_enable;
  logic                                                           norm_enable;

  // Coefficient-file pool, blend mode
  logic                                                           pool_assign_valid;
  kernel_tag_t                                                    pool_assign_tag;
  logic                                                           pool_assign_ready;
  logic           [    POOL_INDEX_WIDTH-1:0]                      pool_assign_file;
  logic           [          POOL_FILES-1:0]                      pool_release;
  logic           [          POOL_FILES-1:0]                      pool_file_valid;
  logic           [    POOL_INDEX_WIDTH-1:0]                      pool_read_file;
  logic                                                           load_wait;

  // Synchronize power request
  ngb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_qreqn_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_qreqn),
      .o_data (qreqn_sync)
  );

  // Gate unit clocks
  for (genvar unit = 0; unit < UNIT_COUNT; unit++) begin : g_unit_clock
    ngb_clock_gate u_clock_gate (
        .i_clk        (i_clk),
        .i_enable     (unit_enables[unit]),
        .i_test_enable(1'b0),
        .o_clk        (unit_clocks[unit])
    );
  end

  assign o_fill_clk = unit_clocks[UNIT_FILL];

  ngb_csr #(
      .SENSOR_BUILD(SENSOR_BUILD)
  ) u_csr (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_psel               (i_psel),
      .i_penable            (i_penable),
      .i_pwrite             (i_pwrite),
      .i_paddr              (i_paddr),
      .i_pwdata             (i_pwdata),
      .i_pstrb              (i_pstrb),
      .o_prdata             (o_prdata),
      .o_pready             (o_pready),
      .o_pslverr            (o_pslverr),
      .o_irq                (o_irq),
      .o_start              (start_command),
      .o_abort              (abort_command),
      .o_kload              (kload_command),
      .o_kload_odd          (kload_odd_command),
      .o_config             (config_shadow),
      .o_kernel_base        (kernel_base),
      .o_odd_kernel_base    (odd_kernel_base),
      .o_kernels_valid      (kernels_valid),
      .o_odd_kernels_valid  (odd_kernels_valid),
      .o_window_active      (window_active),
      .o_status_pending     (status_pending),
      .o_apb_access         (apb_access),
      .i_busy               (job_busy),
      .i_kload_busy         (kload_busy),
      .i_stopped            (stopped),
      .i_phase              (phase),
      .i_job_done           (job_done),
      .i_job_error          (job_error),
      .i_job_aborted        (job_aborted),
      .i_kload_done         (kload_done),
      .i_kload_ok           (kload_ok),
      .i_error_valid        (error_valid),
      .i_error              (error_report),
      .i_thin_status_valid  (thin_status_valid),
      .i_thin_iterations    (thin_iterations),
      .i_thin_converged     (thin_converged),
      .i_unit_enables       (unit_enables),
      .i_tree_enable        (tree_enable),
      .i_norm_enable        (norm_enable),
      .i_load_wait          (load_wait),
      .o_window_valid       (window_valid),
      .o_window_write       (window_write),
      .o_window_address     (window_address),
      .o_window_write_data  (window_write_data),
      .o_window_write_strobe(window_write_strobe),
      .i_window_done        (window_done),
      .i_window_read_data   (window_read_data)
  );

  ngb_ctl #(
      .SENSOR_BUILD(SENSOR_BUILD)
  ) u_ctl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_qreqn_sync       (qreqn_sync),
      .o_qacceptn         (o_qacceptn),
      .o_qdeny            (o_qdeny),
      .o_qactive          (o_qactive),
      .i_start            (start_command),
      .i_abort            (abort_command),
      .i_kload            (kload_command),
      .i_kload_odd        (kload_odd_command),
      .i_config           (config_shadow),
      .i_kernel_base      (kernel_base),
      .i_odd_kernel_base  (odd_kernel_base),
      .i_kernels_valid    (kernels_valid),
      .i_odd_kernels_valid(odd_kernels_valid),
      .i_window_active    (window_active),
      .i_status_pending   (status_pending),
      .i_apb_access       (apb_access),
      .o_busy             (job_busy),
      .o_kload_busy       (kload_busy),
      .o_stopped          (stopped),
      .o_phase            (phase),
      .o_job_done         (job_done),
      .o_job_error        (job_error),
      .o_job_aborted      (job_aborted),
      .o_kload_done       (kload_done),
      .o_kload_ok         (kload_ok),
      .o_error_valid      (error_valid),
      .o_error            (error_report),
      .o_unit_enables     (unit_enables),
      .o_abort            (unit_abort),
      .o_fill_start       (o_fill_start),
      .o_fill_kload_start (o_fill_kload_start),
      .o_fill_kload_odd   (o_fill_kload_odd),
      .i_fill_busy        (i_fill_busy),
      .i_fill_error_valid (i_fill_error_valid),
      .i_fill_error       (i_fill_error),
      .o_grad_start       (grad_start),
      .i_grad_busy        (grad_busy),
      .o_orient_start     (orient_start),
      .i_orient_busy      (orient_busy),
      .o_segm_start       (segm_start),
      .i_segm_busy        (segm_busy),
      .o_freq_start       (freq_start),
      .i_freq_busy        (freq_busy),
      .i_freq_fill_in     (freq_fill_in),
      .o_kbank_start      (kbank_start),
      .o_gabor_start      (gabor_start),
      .i_gabor_busy       (gabor_busy),
      .o_wdma_start       (wdma_start),
      .o_wdma_map_start   (wdma_map_start),
      .i_wdma_busy        (wdma_busy),
      .i_wdma_error_valid (wdma_error_valid),
      .i_wdma_error       (wdma_error),
      .o_thin_pass3_start (thin_pass3_start),
      .o_thin_start       (thin_start),
      .i_thin_busy        (thin_busy)
  );

  assign o_fill_abort  = unit_abort;

  // Give the fill unit the base of the running kernel load
  assign o_kernel_base = o_fill_kload_odd ? odd_kernel_base : kernel_base;
  assign o_fill_config = config_shadow;

  // Select tile client by phase
  always_comb begin
    if (phase == PHASE_PASS3) begin
      tile_valid   = gabor_tile_valid;
      tile_request = gabor_tile_request;
    end else begin
      tile_valid   = grad_tile_valid;
      tile_request = grad_tile_request;
    end
  end

  // Select write client by phase, gabor writes normalized pixels back in pass 3
  always_comb begin
    if (phase == PHASE_PASS3) begin
      fbuf_write_valid    = gabor_write_valid;
      fbuf_write_row      = gabor_write_row;
      fbuf_write_col_word = gabor_write_col_word;
      fbuf_write_data     = gabor_write_data;
    end else begin
      fbuf_write_valid    = i_fbuf_write_valid;
      fbuf_write_row      = i_fbuf_write_row;
      fbuf_write_col_word = i_fbuf_write_col_word;
      fbuf_write_data     = i_fbuf_write_data;
    end
  end

  ngb_fbuf u_fbuf (
      .i_clk           (unit_clocks[UNIT_FBUF]),
      .i_rst_n         (i_rst_n),
      .i_height        (config_shadow.height),
      .i_write_valid   (fbuf_write_valid),
      .i_write_row     (fbuf_write_row),
      .i_write_col_word(fbuf_write_col_word),
      .i_write_data    (fbuf_write_data),
      .i_tile_valid    (tile_valid),
      .i_tile_request  (tile_request),
      .o_tile_valid    (tile_response_valid),
      .o_tile_data     (tile_data),
      .i_gather_valid  (gather_valid),
      .i_gather_samples(gather_samples),
      .i_gather_tag    (gather_tag),
      .o_gather_ready  (gather_ready),
      .o_gather_valid  (gather_response_valid),
      .o_gather_pixels (gather_pixels),
      .o_gather_tag    (gather_response_tag)
  );

  ngb_bmap u_bmap (
      .i_clk       (unit_clocks[UNIT_BMAP]),
      .i_rst_n     (i_rst_n),
      .i_phase     (phase),
      .i_valid     (bmap_valid),
      .i_request   (bmap_request),
      .o_grant     (bmap_grant),
      .o_read_valid(bmap_read_valid),
      .o_read_data (bmap_read_data)
  );

  ngb_grad u_grad (
      .i_clk         (unit_clocks[UNIT_GRAD]),
      .i_rst_n       (i_rst_n),
      .i_start       (grad_start),
      .i_abort       (unit_abort),
      .i_config      (config_shadow),
      .o_busy        (grad_busy),
      .o_tile_valid  (grad_tile_valid),
      .o_tile_request(grad_tile_request),
      .i_tile_valid  (tile_response_valid),
      .i_tile_data   (tile_data),
      .o_sums_valid  (sums_valid),
      .o_sums        (sums),
      .i_sums_ready  (orient_sums_ready & segm_sums_ready)
  );

  // Hand each block's sums to orient and segm together
  ngb_orient u_orient (
      .i_clk            (unit_clocks[UNIT_ORIENT]),
      .i_rst_n          (i_rst_n),
      .i_start          (orient_start),
      .i_abort          (unit_abort),
      .i_config         (config_shadow),
      .o_busy           (orient_busy),
      .i_sums_valid     (sums_valid & segm_sums_ready),
      .i_sums           (sums),
      .o_sums_ready     (orient_sums_ready),
      .o_coherence_valid(coherence_valid),
      .o_coherence      (coherence),
      .i_coherence_ready(coherence_ready),
      .o_bmap_valid     (bmap_valid[BMAP_ORIENT]),
      .o_bmap_request   (bmap_request[BMAP_ORIENT]),
      .i_bmap_grant     (bmap_grant[BMAP_ORIENT])
  );

  ngb_segm u_segm (
      .i_clk            (unit_clocks[UNIT_SEGM]),
      .i_rst_n          (i_rst_n),
      .i_start          (segm_start),
      .i_abort          (unit_abort),
      .i_config         (config_shadow),
      .o_busy           (segm_busy),
      .i_sums_valid     (sums_valid & orient_sums_ready),
      .i_sums           (sums),
      .o_sums_ready     (segm_sums_ready),
      .i_coherence_valid(coherence_valid),
      .i_coherence      (coherence),
      .o_coherence_ready(coherence_ready),
      .o_bmap_valid     (bmap_valid[BMAP_SEGM]),
      .o_bmap_request   (bmap_request[BMAP_SEGM]),
      .i_bmap_grant     (bmap_grant[BMAP_SEGM])
  );

  ngb_freq u_freq (
      .i_clk            (unit_clocks[UNIT_FREQ]),
      .i_rst_n          (i_rst_n),
      .i_start          (freq_start),
      .i_abort          (unit_abort),
      .i_config         (config_shadow),
      .o_busy           (freq_busy),
      .o_fill_in        (freq_fill_in),
      .o_gather_valid   (gather_valid),
      .o_gather_samples (gather_samples),
      .o_gather_tag     (gather_tag),
      .i_gather_ready   (gather_ready),
      .i_gather_valid   (gather_response_valid),
      .i_gather_pixels  (gather_pixels),
      .i_gather_tag     (gather_response_tag),
      .o_bmap_valid     (bmap_valid[BMAP_FREQ]),
      .o_bmap_request   (bmap_request[BMAP_FREQ]),
      .i_bmap_grant     (bmap_grant[BMAP_FREQ]),
      .i_bmap_read_valid(bmap_read_valid[BMAP_FREQ]),
      .i_bmap_read_data (bmap_read_data)
  );

  // Keep the kernels and lend coefficient files to the filter
  ngb_kbank u_kbank (
      .i_clk                (unit_clocks[UNIT_KBANK]),
      .i_rst_n              (i_rst_n),
      .i_start              (kbank_start),
      .i_abort              (unit_abort),
      .i_blend              (config_shadow.blend),
      .i_quad               (config_shadow.quad),
      .i_load_valid         (i_kernel_write_valid),
      .i_load_address       (i_kernel_write_address),
      .i_load_data          (i_kernel_write_data),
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
      .i_assign_valid       (pool_assign_valid),
      .i_assign_tag         (pool_assign_tag),
      .o_assign_ready       (pool_assign_ready),
      .o_assign_file        (pool_assign_file),
      .i_release            (pool_release),
      .o_file_valid         (pool_file_valid),
      .i_read_file          (pool_read_file),
      .i_read_odd           (pool_read_odd),
      .o_coefficients       (coefficients)
  );

  ngb_gabor u_gabor (
      .i_clk                (unit_clocks[UNIT_GABOR]),
      .i_rst_n              (i_rst_n),
      .i_start              (gabor_start),
      .i_abort              (unit_abort),
      .i_config             (config_shadow),
      .o_busy               (gabor_busy),
      .o_tile_valid         (gabor_tile_valid),
      .o_tile_request       (gabor_tile_request),
      .i_tile_valid         (tile_response_valid),
      .i_tile_data          (tile_data),
      .o_fbuf_write_valid   (gabor_write_valid),
      .o_fbuf_write_row     (gabor_write_row),
      .o_fbuf_write_col_word(gabor_write_col_word),
      .o_fbuf_write_data    (gabor_write_data),
      .o_bmap_valid         (bmap_valid[BMAP_GABOR]),
      .o_bmap_request       (bmap_request[BMAP_GABOR]),
      .i_bmap_grant         (bmap_grant[BMAP_GABOR]),
      .i_bmap_read_valid    (bmap_read_valid[BMAP_GABOR]),
      .i_bmap_read_data     (bmap_read_data),
      .o_next_valid         (next_valid),
      .o_next_kernel        (next_kernel),
      .o_next_transform     (next_transform),
      .i_next_ready         (next_ready),
      .i_next_loaded        (next_loaded),
      .o_advance            (advance),
      .i_coefficients       (coefficients),
      .o_assign_valid       (pool_assign_valid),
      .o_assign_tag         (pool_assign_tag),
      .i_assign_ready       (pool_assign_ready),
      .i_assign_file        (pool_assign_file),
      .o_release            (pool_release),
      .i_file_valid         (pool_file_valid),
      .o_read_file          (pool_read_file),
      .o_read_odd           (pool_read_odd),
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

  ngb_wdma u_wdma (
      .i_clk              (unit_clocks[UNIT_WDMA]),
      .i_rst_n            (i_rst_n),
      .i_start            (wdma_start),
      .i_map_start        (wdma_map_start),
      .i_abort            (unit_abort),
      .i_config           (config_shadow),
      .o_busy             (wdma_busy),
      .o_error_valid      (wdma_error_valid),
      .o_error            (wdma_error),
      .i_pixel_valid      (pixel_valid),
      .i_pixel            (pixel),
      .o_credit_return    (credit_return),
      .i_odd_valid        (odd_valid),
      .i_odd_pixel        (odd_pixel),
      .o_odd_credit_return(odd_credit_return),
      .i_bin_valid        (bin_valid),
      .i_bin_data         (bin_data),
      .o_bin_ready        (bin_ready),
      .i_skel_valid       (skel_valid),
      .i_skel_data        (skel_data),
      .o_skel_ready       (skel_ready),
      .o_bmap_valid       (bmap_valid[BMAP_WDMA]),
      .o_bmap_request     (bmap_request[BMAP_WDMA]),
      .i_bmap_grant       (bmap_grant[BMAP_WDMA]),
      .i_bmap_read_valid  (bmap_read_valid[BMAP_WDMA]),
      .i_bmap_read_data   (bmap_read_data),
      .o_awid             (o_awid),
      .o_awaddr           (o_awaddr),
      .o_awlen            (o_awlen),
      .o_awsize           (o_awsize),
      .o_awburst          (o_awburst),
      .o_awcache          (o_awcache),
      .o_awprot           (o_awprot),
      .o_awvalid          (o_awvalid),
      .i_awready          (i_awready),
      .o_wdata            (o_wdata),
      .o_wstrb            (o_wstrb),
      .o_wlast            (o_wlast),
      .o_wvalid           (o_wvalid),
      .i_wready           (i_wready),
      .i_bid              (i_bid),
      .i_bresp            (i_bresp),
      .i_bvalid           (i_bvalid),
      .o_bready           (o_bready)
  );

  // Binarize the even byte lane in pass 3 and thin in pass 4
  ngb_thin u_thin (
      .i_clk             (unit_clocks[UNIT_THIN]),
      .i_rst_n           (i_rst_n),
      .i_config          (config_shadow),
      .i_pass3_start     (thin_pass3_start),
      .i_pixel_valid     (pixel_valid),
      .i_pixel           (pixel),
      .i_pixel_foreground(pixel_foreground),
      .i_start           (thin_start),
      .i_abort           (unit_abort),
      .o_busy            (thin_busy),
      .o_status_valid    (thin_status_valid),
      .o_iterations      (thin_iterations),
      .o_converged       (thin_converged),
      .o_bin_valid       (bin_valid),
      .o_bin_data        (bin_data),
      .i_bin_ready       (bin_ready),
      .o_skel_valid      (skel_valid),
      .o_skel_data       (skel_data),
      .i_skel_ready      (skel_ready)
  );

`ifndef SYNTHESIS
  // Check bit-image words only in pass 4 and its abort drain
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (bin_valid || skel_valid) |-> (phase == PHASE_PASS4 || phase == PHASE_ABORT))
  else $error("ngb_engine: bit-image word outside pass 4");

  // Check one tile client per phase
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(grad_tile_valid && gabor_tile_valid))
  else $error("ngb_engine: two tile clients at once");

  // Check frame-buffer writes by the fill unit only in fill
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_fbuf_write_valid |-> (phase == PHASE_FILL || phase == PHASE_ABORT))
  else $error("ngb_engine: frame-buffer write from the fill unit outside fill");

  // Check frame-buffer writes by gabor only in pass 3
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   gabor_write_valid |-> (phase == PHASE_PASS3 || phase == PHASE_ABORT))
  else $error("ngb_engine: frame-buffer write from gabor outside pass 3");

  // Check kernel writes only while loading
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kernel_write_valid |-> kload_busy)
  else $error("ngb_engine: kernel write outside a load");
`endif

endmodule
