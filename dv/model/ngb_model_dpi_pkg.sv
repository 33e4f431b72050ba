// Ningbo-GFB model imports
package ngb_model_dpi_pkg;

  // Whole job. Returns 0, 1 for a size error, or -1 for a short array.
  // Open-array actuals must be fixed-size unpacked arrays, because Verilator 5.052 refuses
  // dynamic arrays and queues. Declare arrays of the largest frame. The job uses the first
  // W*H bytes of frame and image and the first (W/16)*(H/16) records. Output arrays are
  // copied back whole, so their other elements are not kept. blend is MODE.BLEND, quad
  // MODE.QUAD and odd_shift ODD_SHIFT. They come last with a default of 0, so a call without
  // them runs a plain job. A quad job here filters with the odd kernels set by
  // ngb_dpi_set_odd_kernel_byte and leaves its odd image for ngb_dpi_get_odd_byte. thin is
  // MODE.THIN, and thin_threshold, thin_polarity and thin_max_iterations the THIN_CTRL fields,
  // last in every job call with a default of 0. A thin job leaves its bit images and status
  // for the thin mode calls below.
  import "DPI-C" function int ngb_dpi_run_job(
    input int unsigned width,
    input int unsigned height,
    input int unsigned variance_threshold,
    input int unsigned coherence_threshold,
    input int unsigned target_deviation,
    input int unsigned default_frequency,
    input int unsigned output_shift,
    input int unsigned output_offset,
    input int unsigned fill_value,
    input byte unsigned frame[],
    input byte unsigned kernels[],
    output int unsigned records[],
    output byte unsigned image[],
    input int unsigned blend = 0,
    input int unsigned quad = 0,
    input int unsigned odd_shift = 0,
    input int unsigned thin = 0,
    input int unsigned thin_threshold = 0,
    input int unsigned thin_polarity = 0,
    input int unsigned thin_max_iterations = 0
  );

  // Whole job in quad mode with the odd kernels and the odd image as arrays. odd_image holds
  // each odd byte as its unsigned 8-bit pattern. Returns as ngb_dpi_run_job.
  import "DPI-C" function int ngb_dpi_run_quad_job(
    input int unsigned width,
    input int unsigned height,
    input int unsigned variance_threshold,
    input int unsigned coherence_threshold,
    input int unsigned target_deviation,
    input int unsigned default_frequency,
    input int unsigned output_shift,
    input int unsigned output_offset,
    input int unsigned fill_value,
    input byte unsigned frame[],
    input byte unsigned kernels[],
    input byte unsigned odd_kernels[],
    output int unsigned records[],
    output byte unsigned image[],
    output byte unsigned odd_image[],
    input int unsigned blend,
    input int unsigned odd_shift,
    input int unsigned thin = 0,
    input int unsigned thin_threshold = 0,
    input int unsigned thin_polarity = 0,
    input int unsigned thin_max_iterations = 0
  );

  // Element-wise job for data kept in dynamic arrays. Set the frame and the kernels byte by
  // byte, run, then read the image and the records. Unset bytes keep earlier values.
  import "DPI-C" function void ngb_dpi_set_frame_byte(
    input int unsigned  index,
    input byte unsigned value
  );

  import "DPI-C" function void ngb_dpi_set_kernel_byte(
    input int unsigned  index,
    input byte unsigned value
  );

  import "DPI-C" function void ngb_dpi_set_odd_kernel_byte(
    input int unsigned  index,
    input byte unsigned value
  );

  import "DPI-C" function int ngb_dpi_run_set_job(
    input int unsigned width,
    input int unsigned height,
    input int unsigned variance_threshold,
    input int unsigned coherence_threshold,
    input int unsigned target_deviation,
    input int unsigned default_frequency,
    input int unsigned output_shift,
    input int unsigned output_offset,
    input int unsigned fill_value,
    input int unsigned blend = 0,
    input int unsigned quad = 0,
    input int unsigned odd_shift = 0,
    input int unsigned thin = 0,
    input int unsigned thin_threshold = 0,
    input int unsigned thin_polarity = 0,
    input int unsigned thin_max_iterations = 0
  );

  import "DPI-C" function byte unsigned ngb_dpi_get_image_byte(input int unsigned index);

  import "DPI-C" function int unsigned ngb_dpi_get_record(input int unsigned index);

  // Odd byte of one pixel of the last job of any of the three job calls, 0 when QUAD was clear
  import "DPI-C" function byte unsigned ngb_dpi_get_odd_byte(input int unsigned index);

  // Odd sum of the same pixel: acc_o in plain mode, S_o in blend mode, 0 in the background
  import "DPI-C" function longint ngb_dpi_trace_odd_sum(input int unsigned index);

  // Thin mode results of the last job of any of the three job calls. Byte index i is the
  // byte at BIN_BASE + i or SKEL_BASE + i, H * ngb_dpi_bit_row_bytes(W) bytes each, and a
  // job with THIN clear gives 0 everywhere.
  import "DPI-C" function byte unsigned ngb_dpi_get_binary_byte(input int unsigned index);
  import "DPI-C" function byte unsigned ngb_dpi_get_skeleton_byte(input int unsigned index);
  // Bytes of each bit image of the last job, 0 when THIN was clear
  import "DPI-C" function int ngb_dpi_get_bit_image_bytes();
  // Both bit images as arrays, at most 12,800 bytes each. Returns the bytes of each, or -1
  // for an array that is too short. Other elements are set to 0.
  import "DPI-C" function int ngb_dpi_get_bit_images(
    output byte unsigned binary[],
    output byte unsigned skeleton[]
  );
  // THIN_STATUS as read after the job (3:0 ITERATIONS, 8 CONVERGED), and the passes of pass 4
  import "DPI-C" function int unsigned ngb_dpi_get_thin_status();
  import "DPI-C" function int unsigned ngb_dpi_get_thin_passes();
  // Bytes of a bit-image row, and the cycle bound of one pass over the store
  import "DPI-C" function int ngb_dpi_bit_row_bytes(input int width);
  import "DPI-C" function int unsigned ngb_dpi_thin_pass_bound(
    input int width,
    input int height
  );
  // Intermediate values of one block of the last job, from either job call
  import "DPI-C" function void ngb_dpi_trace_block(
    input int block,
    output int unsigned gxx,
    output int unsigned gyy,
    output int gxy,
    output int unsigned pixel_sum,
    output int unsigned square_sum,
    output int vx,
    output int vy,
    output int unsigned t,
    output longint sx,
    output longint sy,
    output byte unsigned raw_mask,
    output byte measured_frequency
  );

  // Record of one block of the last job, and the job's size in blocks
  import "DPI-C" function int unsigned ngb_dpi_trace_record(
    input  int block,
    output int block_width,
    output int block_height
  );

  // Source of one block's frequency bin in the last job: -1 background, 0 the search,
  // 1 to 4 the fill-in iteration, 5 the default bin, -2 no job or a replay mismatch
  import "DPI-C" function int ngb_dpi_trace_fill_round(input int block);

  import "DPI-C" function void ngb_dpi_trace_signature(
    input int block,
    output int unsigned signature[]
  );

  // Orientation
  import "DPI-C" function void ngb_dpi_cordic(
    input longint x,
    input longint y,
    output longint magnitude,
    output int unsigned angle
  );

  import "DPI-C" function void ngb_dpi_block_sums(
    input byte unsigned frame[],
    input int width,
    input int height,
    input int br,
    input int bc,
    output int unsigned gxx,
    output int unsigned gyy,
    output int gxy,
    output int unsigned pixel_sum,
    output int unsigned square_sum
  );

  import "DPI-C" function void ngb_dpi_block_vector(
    input int unsigned gxx,
    input int unsigned gyy,
    input int gxy,
    output int vx,
    output int vy,
    output int unsigned t
  );

  import "DPI-C" function int unsigned ngb_dpi_coherence(
    input int unsigned gxx,
    input int unsigned gyy,
    input int gxy
  );

  import "DPI-C" function int unsigned ngb_dpi_coherence_of_vector(
    input int vx,
    input int vy,
    input int unsigned t
  );

  import "DPI-C" function void ngb_dpi_smooth(
    input int vx[],
    input int vy[],
    input int bw,
    input int bh,
    input int br,
    input int bc,
    output longint sx,
    output longint sy
  );

  import "DPI-C" function int ngb_dpi_orientation_bin(
    input longint sx,
    input longint sy
  );

  // Segmentation
  import "DPI-C" function int unsigned ngb_dpi_mean(input int unsigned pixel_sum);

  import "DPI-C" function int unsigned ngb_dpi_variance(
    input int unsigned pixel_sum,
    input int unsigned square_sum
  );

  import "DPI-C" function int unsigned ngb_dpi_gain(
    input int unsigned variance,
    input int unsigned target_deviation
  );

  import "DPI-C" function void ngb_dpi_morphology(
    input byte unsigned raw[],
    input int bw,
    input int bh,
    output byte unsigned final_mask[]
  );

  // Frequency, a bin or -1 when the block fails
  import "DPI-C" function int ngb_dpi_block_frequency(
    input byte unsigned frame[],
    input int width,
    input int height,
    input int br,
    input int bc,
    input int orientation_bin,
    output int unsigned signature[]
  );

  import "DPI-C" function int ngb_dpi_frequency_bin(input int unsigned signature[]);

  // Measured holds a bin, or -1 for a failed or unvisited block
  import "DPI-C" function void ngb_dpi_fill_in(
    input byte unsigned foreground[],
    input byte measured[],
    input int bw,
    input int bh,
    input int unsigned default_frequency,
    output byte unsigned frequency[]
  );

  // Kernels
  import "DPI-C" function void ngb_dpi_coefficient_file(
    input byte unsigned kernels[],
    input int q,
    input int t,
    output shortint file[]
  );

  import "DPI-C" function void ngb_dpi_block_kernel(
    input byte unsigned kernels[],
    input int orientation_bin,
    input int frequency_bin,
    output shortint coefficients[]
  );

  // Pass 3
  import "DPI-C" function int ngb_dpi_normalize(
    input int unsigned pixel,
    input int unsigned mean,
    input int unsigned gain
  );

  import "DPI-C" function int unsigned ngb_dpi_output_pixel(
    input longint acc,
    input int unsigned output_shift,
    input int unsigned output_offset
  );

  // Blend mode weights of pixel (y, x) in 1024ths, and the output byte of a blended sum
  import "DPI-C" function void ngb_dpi_blend_weights(
    input int y,
    input int x,
    output int own,
    output int horizontal,
    output int vertical,
    output int diagonal
  );

  import "DPI-C" function int unsigned ngb_dpi_blend_output_pixel(
    input longint sum,
    input int unsigned output_shift,
    input int unsigned output_offset
  );

  import "DPI-C" function int unsigned ngb_dpi_record(
    input int orientation_bin,
    input int frequency_bin,
    input int foreground,
    input int unsigned coherence,
    input int unsigned mean,
    input int unsigned gain
  );

endpackage
