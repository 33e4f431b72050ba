// Ningbo-GFB model DPI test
module tb_model_dpi;
  import ngb_model_dpi_pkg::*;

  int passed = 0;
  int failed = 0;

  // Pass fixed-size unpacked arrays, the only open-array actuals Verilator takes
  byte unsigned frame[64*64];
  byte unsigned image[64*64];
  // Receives nothing, because the call that takes it is refused
  /* verilator lint_off UNUSEDSIGNAL */
  byte unsigned short_image[100];
  /* verilator lint_on UNUSEDSIGNAL */
  byte unsigned kernels[6400];
  byte unsigned kernels_pair[6400];
  byte unsigned odd_kernels[6400];
  byte unsigned odd_image[64*64];
  byte unsigned plain_image[64*64];
  int unsigned records[16];
  int unsigned signature[32];
  shortint file[113];
  shortint window[225];
  byte unsigned raw[36];
  byte unsigned final_mask[36];
  byte unsigned foreground[9];
  byte measured[9];
  byte unsigned frequency[9];
  int vectors_x[20];
  int vectors_y[20];

  // Arrays of the largest frame, of which a job uses the first W * H bytes
  byte unsigned frame_max[256*400];
  byte unsigned image_max[256*400];
  int unsigned records_max[400];

  // Bit images of the largest frame, and arrays too short for a 64 x 64 one
  byte unsigned binary[12800];
  byte unsigned skeleton[12800];
  byte unsigned first_binary[12800];
  /* verilator lint_off UNUSEDSIGNAL */
  byte unsigned short_binary[100];
  byte unsigned short_skeleton[100];
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic check(input string what, input longint seen, input longint expected);
    if (seen == expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: seen %0d, expected %0d", what, seen, expected);
    end
  endtask

  // Pack coefficient i of kernel q as a 10-bit field
  task automatic pack_coefficient(ref byte unsigned bytes[6400], input int q, input int i,
                                  input int value);
    int word = i / 12;
    int first_bit = 10 * (i % 12);
    int base = 16 * (10 * q + word);
    for (int b = 0; b < 10; b++) begin
      int position = first_bit + b;
      bytes[base+position/8][position%8] = value[b];
    end
  endtask

  function automatic int coefficient_value(input int q, input int i);
    return ((q * 7 + i * 9) % 1024) - 512;
  endfunction

  initial begin
    longint magnitude;
    int unsigned angle;
    int unsigned gxx;
    int unsigned gyy;
    int gxy;
    int unsigned pixel_sum;
    int unsigned square_sum;
    int vx;
    int vy;
    int unsigned t;
    longint sx;
    longint sy;
    byte unsigned raw_bit;
    byte measured_bin;
    int status;
    int left_value;
    int right_value;
    int good;
    int own_weight;
    int horizontal_weight;
    int vertical_weight;
    int diagonal_weight;
    longint odd_sum;
    int odd_value;
    int ones;
    bit ridge;
    bit [31:0] thin_status;

    $display("test: CORDIC");
    ngb_dpi_cordic(1000, 0, magnitude, angle);
    check("cordic(1000, 0) magnitude", magnitude, 1649);
    check("cordic(1000, 0) angle", angle, 11);
    ngb_dpi_cordic(0, 1000, magnitude, angle);
    check("cordic(0, 1000) magnitude", magnitude, 1647);
    check("cordic(0, 1000) angle", angle, 16391);
    ngb_dpi_cordic(-1000, 0, magnitude, angle);
    check("cordic(-1000, 0) magnitude", magnitude, 1649);
    check("cordic(-1000, 0) angle", angle, 32779);
    ngb_dpi_cordic(100000, -57735, magnitude, angle);
    check("cordic(100000, -57735) magnitude", magnitude, 190153);
    check("cordic(100000, -57735) angle", angle, 60075);

    $display("test: orientation bin and coherence");
    check("zero vector bin", ngb_dpi_orientation_bin(0, 0), 0);
    check("bin of (1000, 0)", ngb_dpi_orientation_bin(1000, 0), 8);
    check("bin of (-1000, 0)", ngb_dpi_orientation_bin(-1000, 0), 0);
    check("bin of (0, -1000)", ngb_dpi_orientation_bin(0, -1000), 4);
    check("bin of (1000, 1000)", ngb_dpi_orientation_bin(1000, 1000), 10);
    check("coherence of a ramp", ngb_dpi_coherence(65536, 0, 0), 255);
    check("coherence with t = 0", ngb_dpi_coherence(1000, 23, -5), 0);
    check("coherence of a vector", ngb_dpi_coherence_of_vector(61, 0, 61), 255);
    ngb_dpi_block_vector(100, 1000, -1, vx, vy, t);
    check("vx floors", vx, -1);
    check("vy floors", vy, -1);
    check("t", t, 1);

    $display("test: smoothing");
    foreach (vectors_x[i]) begin
      vectors_x[i] = 1;
      vectors_y[i] = -2;
    end
    ngb_dpi_smooth(vectors_x, vectors_y, 4, 5, 0, 0, sx, sy);
    check("corner sx", sx, 36);
    check("corner sy", sy, -72);
    ngb_dpi_smooth(vectors_x, vectors_y, 4, 5, 2, 1, sx, sy);
    check("block (2, 1) sx", sx, 72);

    $display("test: segmentation and gain");
    check("gain variance 400 target 40", ngb_dpi_gain(400, 40), 64);
    check("gain variance 0", ngb_dpi_gain(0, 40), 255);
    check("gain variance 16256 target 40", ngb_dpi_gain(16256, 40), 10);
    check("mean rounds half up", ngb_dpi_mean(128), 1);
    check("variance of 2x over 16 columns", ngb_dpi_variance(3840, 79360), 85);
    foreach (raw[i]) raw[i] = 0;
    raw[0] = 1;
    raw[1] = 1;
    raw[6] = 1;
    raw[7] = 1;
    ngb_dpi_morphology(raw, 6, 6, final_mask);
    good = 0;
    foreach (final_mask[i]) good += final_mask[i];
    check("corner 2 x 2 survives", good, 4);
    foreach (raw[i]) raw[i] = 0;
    raw[14] = 1;
    raw[15] = 1;
    raw[20] = 1;
    raw[21] = 1;
    ngb_dpi_morphology(raw, 6, 6, final_mask);
    good = 0;
    foreach (final_mask[i]) good += final_mask[i];
    check("interior 2 x 2 vanishes", good, 0);

    $display("test: frequency");
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < 64; x++) begin
        frame[y*64+x] = (y % 8 == 0) ? 8'd200 : 8'd50;
      end
    end
    ngb_dpi_block_sums(frame, 64, 64, 1, 1, gxx, gyy, gxy, pixel_sum, square_sum);
    check("stripe GXX", gxx, 0);
    check("stripe GYY, rows 17, 23, 25 and 31", gyy, 4 * 16 * 600 * 600);
    check("stripe GXY", gxy, 0);
    check("stripe S1", pixel_sum, 16 * (200 + 7 * 50) * 2);
    check("stripe S2", square_sum, 16 * (2 * 40000 + 14 * 2500));
    check("stripe period 8 is bin 2", ngb_dpi_block_frequency(frame, 64, 64, 1, 1, 0, signature),
          2);
    check("stripe sig[0]", signature[0], 3200);
    check("stripe sig[1]", signature[1], 800);
    check("frequency bin of the signature", ngb_dpi_frequency_bin(signature), 2);
    foreach (signature[i]) signature[i] = 0;
    signature[2]  = 100;
    signature[17] = 100;
    check("period 15 is bin 7", ngb_dpi_frequency_bin(signature), 7);
    signature[18] = 100;
    signature[17] = 0;
    check("period 16 fails", ngb_dpi_frequency_bin(signature), -1);
    foreach (foreground[i]) begin
      foreground[i] = 1;
      measured[i]   = -1;
    end
    measured[0]   = 1;
    measured[1]   = 2;
    foreground[2] = 0;
    foreground[3] = 0;
    foreground[5] = 0;
    foreground[6] = 0;
    foreground[7] = 0;
    foreground[8] = 0;
    ngb_dpi_fill_in(foreground, measured, 3, 3, 6, frequency);
    check("fill-in bins 1 and 2 round up", frequency[4], 2);
    check("fill-in background", frequency[2], 0);

    $display("test: kernels");
    foreach (kernels[i]) kernels[i] = 8'hA5;
    for (int q = 0; q < 40; q++) begin
      for (int i = 0; i < 113; i++) begin
        pack_coefficient(kernels, q, i, coefficient_value(q, i));
      end
    end
    ngb_dpi_coefficient_file(kernels, 13, 0, file);
    good = 1;
    foreach (file[i]) if (file[i] != coefficient_value(13, i)) good = 0;
    check("transform 0 file is the canonical kernel", good, 1);
    ngb_dpi_coefficient_file(kernels, 13, 1, file);
    check("transform 1 file[1] is canonical 15", file[1], coefficient_value(13, 15));
    ngb_dpi_coefficient_file(kernels, 13, 3, file);
    check("transform 3 file[7] is canonical 7", file[7], coefficient_value(13, 7));
    check("transform 3 file[0] is canonical 224 - 210", file[0], coefficient_value(13, 14));
    ngb_dpi_block_kernel(kernels, 5, 2, window);
    check("bin 5 uses kernel 26 transposed", window[1], coefficient_value(26, 15));
    check("block kernel is point symmetric", window[224-1], window[1]);
    ngb_dpi_coefficient_file(kernels, 26, 5, file);
    good = 1;
    foreach (file[i]) if (file[i] != window[i]) good = 0;
    check("transform 5 equals transform 1", good, 1);

    $display("test: pass 3 arithmetic");
    check("normalize saturates", ngb_dpi_normalize(200, 100, 64), 127);
    check("normalize floors", ngb_dpi_normalize(99, 100, 17), -1);
    check("normalize low", ngb_dpi_normalize(0, 255, 255), -128);
    check("output shift 1 rounds -3", ngb_dpi_output_pixel(-3, 1, 128), 127);
    check("output shift 13", ngb_dpi_output_pixel(900000, 13, 100), 210);
    check("output saturates", ngb_dpi_output_pixel(1000, 0, 0), 255);
    check("record packing", ngb_dpi_record(15, 7, 1, 'hAB, 'hCD, 'hEF), 'hEFCDABFF);

    $display("test: job on a flat frame");
    foreach (frame[i]) frame[i] = 128;
    status = ngb_dpi_run_job(64, 64, 1, 0, 40, 0, 0, 0, 33, frame, kernels, records, image);
    check("flat job status", status, 0);
    good = 1;
    foreach (records[i]) if (records[i] != 32'hFF80_0000) good = 0;
    check("flat records", good, 1);
    good = 1;
    foreach (image[i]) if (image[i] != 33) good = 0;
    check("flat image is the fill value", good, 1);
    status = ngb_dpi_run_job(48, 64, 1, 0, 40, 0, 0, 0, 33, frame, kernels, records, image);
    check("width 48 is a size error", status, 1);
    status = ngb_dpi_run_job(64, 64, 1, 0, 40, 0, 0, 0, 33, frame, kernels, records, short_image);
    check("short image array is refused", status, -1);

    $display("test: job on stripes with fixed-size arrays");
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < 64; x++) begin
        frame[y*64+x] = ((y % 8 == 0) ? 8'd200 : 8'd50) + 8'(x % 3);
      end
    end
    foreach (kernels_pair[i]) kernels_pair[i] = 0;
    // Set coefficient 111 to 1, bit 30 of word 9
    for (int q = 0; q < 40; q++) begin
      kernels_pair[16*(10*q+9)+3][6] = 1'b1;
    end
    status = ngb_dpi_run_job(64, 64, 0, 0, 40, 0, 0, 128, 0, frame, kernels_pair, records, image);
    check("stripe job status", status, 0);
    good = 1;
    foreach (records[i]) if (records[i][7:0] != 8'hA0) good = 0;
    check("stripe records bin 0, frequency 2, foreground", good, 1);
    good = 1;
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < 64; x++) begin
        automatic int left = (x > 0) ? x - 1 : 0;
        automatic int right = (x < 63) ? x + 1 : 63;
        automatic bit [15:0] left_fields = records[(y/16)*4+left/16][31:16];
        automatic bit [15:0] right_fields = records[(y/16)*4+right/16][31:16];
        automatic int expected;
        left_value =
            ngb_dpi_normalize(32'(frame[y*64+left]), 32'(left_fields[7:0]), 32'(left_fields[15:8]));
        right_value = ngb_dpi_normalize(32'(frame[y*64+right]), 32'(right_fields[7:0]),
                                        32'(right_fields[15:8]));
        expected = 128 + left_value + right_value;
        if (expected > 255) expected = 255;
        if (expected < 0) expected = 0;
        if (image[y*64+x] != expected) good = 0;
      end
    end
    check("pair kernel image", good, 1);
    ngb_dpi_trace_block(5, gxx, gyy, gxy, pixel_sum, square_sum, vx, vy, t, sx, sy, raw_bit,
                        measured_bin);
    check("trace raw mask", raw_bit, 1);
    check("trace measured bin", measured_bin, 2);
    check("trace mean matches the record", ngb_dpi_mean(pixel_sum), records[5][23:16]);
    ngb_dpi_trace_signature(5, signature);
    // Row 40 is a ridge, and columns 16 to 31 add 16 from the x mod 3 term
    check("trace signature sample", signature[0], 16 * 200 + 16);

    $display("test: job with arrays of the largest frame");
    foreach (frame_max[i]) frame_max[i] = (i < 64 * 64) ? frame[i] : 8'hEE;
    status = ngb_dpi_run_job(64, 64, 0, 0, 40, 0, 0, 128, 0, frame_max, kernels_pair, records_max,
                             image_max);
    check("largest-array job status", status, 0);
    good = 1;
    foreach (records[i]) if (records_max[i] != records[i]) good = 0;
    foreach (image[i]) if (image_max[i] != image[i]) good = 0;
    check("largest-array job matches", good, 1);

    $display("test: element-wise job");
    foreach (frame[i]) ngb_dpi_set_frame_byte(i, frame[i]);
    foreach (kernels_pair[i]) ngb_dpi_set_kernel_byte(i, kernels_pair[i]);
    status = ngb_dpi_run_set_job(64, 64, 0, 0, 40, 0, 0, 128, 0);
    check("element-wise job status", status, 0);
    good = 1;
    foreach (records[i]) if (ngb_dpi_get_record(i) != records[i]) good = 0;
    foreach (image[i]) if (ngb_dpi_get_image_byte(i) != image[i]) good = 0;
    check("element-wise job matches", good, 1);

    $display("test: blend mode");
    ngb_dpi_blend_weights(20, 28, own_weight, horizontal_weight, vertical_weight,
                          diagonal_weight);
    check("(20, 28) own weight", own_weight, 575);
    check("(20, 28) horizontal weight", horizontal_weight, 225);
    check("(20, 28) vertical weight", vertical_weight, 161);
    check("(20, 28) diagonal weight", diagonal_weight, 63);
    check("blend output rounds 512 up at shift 0", ngb_dpi_blend_output_pixel(512, 0, 100), 101);
    check("blend output of 1024 acc is plain", ngb_dpi_blend_output_pixel(-3 * 1024, 1, 128),
          ngb_dpi_output_pixel(-3, 1, 128));
    // Stripes of period 8 in block column 0 and 12 in column 1, flat columns 2 and 3
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < 64; x++) begin
        automatic int period8[8] = '{60, 42, 0, -42, -60, -42, 0, 42};
        automatic int period12[12] = '{60, 52, 30, 0, -30, -52, -60, -52, -30, 0, 30, 52};
        automatic int value = 128;
        if (x < 16) value += period8[y%8];
        else if (x < 32) value += period12[y%12];
        frame[y*64+x] = 8'(value);
      end
    end
    // Centre tap only: 100 in kernel 2, -60 in kernel 5, 40 in kernel 6
    foreach (kernels_pair[i]) kernels_pair[i] = 0;
    for (int q = 0; q < 40; q++) begin
      pack_coefficient(kernels_pair, q, 112, (q == 2) ? 100 : (q == 5) ? -60 : (q == 6) ? 40 : 1);
    end
    status = ngb_dpi_run_job(64, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair, records,
                             image);
    check("plain job without the blend argument", status, 0);
    check("plain pixel (20, 20) saturates", image[20*64+20], 255);
    status = ngb_dpi_run_job(64, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair, records,
                             image, 1);
    check("blend job status", status, 0);
    check("blend pixel (20, 20) mixes kernels 5, 6 and 2", image[20*64+20], 145);
    check("blend pixel (20, 28) has background neighbours", image[20*64+28], 222);
    check("blend pixel of a background block is the fill value", image[2*64+33], 9);
    foreach (frame[i]) ngb_dpi_set_frame_byte(i, frame[i]);
    foreach (kernels_pair[i]) ngb_dpi_set_kernel_byte(i, kernels_pair[i]);
    status = ngb_dpi_run_set_job(64, 64, 100, 0, 40, 0, 3, 128, 9, 1);
    check("element-wise blend job status", status, 0);
    good = 1;
    foreach (image[i]) if (ngb_dpi_get_image_byte(i) != image[i]) good = 0;
    check("element-wise blend job matches", good, 1);
    status = ngb_dpi_run_set_job(64, 64, 100, 0, 40, 0, 3, 128, 9);
    check("element-wise job without the blend argument is plain",
          ngb_dpi_get_image_byte(20 * 64 + 20), 255);

    $display("test: quad mode");
    // Odd tap pair K(0, -1) = c, K(0, 1) = -c, with c = q + 1, and coefficient 112 ignored
    foreach (odd_kernels[i]) odd_kernels[i] = 0;
    for (int q = 0; q < 40; q++) begin
      pack_coefficient(odd_kernels, q, 111, q + 1);
      pack_coefficient(odd_kernels, q, 112, 300);
    end
    status = ngb_dpi_run_job(64, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair, records,
                             plain_image);
    check("plain job before quad", status, 0);
    status = ngb_dpi_run_quad_job(64, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair,
                                  odd_kernels, records, image, odd_image, 0, 2);
    check("plain quad job status", status, 0);
    good = 1;
    foreach (image[i]) if (image[i] != plain_image[i]) good = 0;
    check("plain quad image equals the plain image", good, 1);
    check("odd byte of a background block is 0", odd_image[2*64+33], 0);
    check("odd byte of a flat neighbourhood is 0", odd_image[20*64+20], 0);
    good = 1;
    foreach (odd_image[i]) begin
      odd_sum = ngb_dpi_trace_odd_sum(i);
      odd_value = int'((odd_sum + 2) >>> 2);
      if (odd_value > 127) odd_value = 127;
      if (odd_value < -128) odd_value = -128;
      if (odd_image[i] != 8'(odd_value) || ngb_dpi_get_odd_byte(i) != odd_image[i]) good = 0;
    end
    check("odd bytes round and clamp the traced acc_o at shift 2", good, 1);
    good = 0;
    foreach (odd_image[i]) if (odd_image[i] != 0) good++;
    check("some odd bytes are not 0", good > 100, 1);
    foreach (odd_kernels[i]) ngb_dpi_set_odd_kernel_byte(i, odd_kernels[i]);
    status = ngb_dpi_run_job(64, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair, records,
                             image, 0, 1, 2);
    check("quad job by ngb_dpi_run_job status", status, 0);
    good = 1;
    foreach (odd_image[i]) if (ngb_dpi_get_odd_byte(i) != odd_image[i]) good = 0;
    foreach (image[i]) if (image[i] != plain_image[i]) good = 0;
    check("ngb_dpi_run_job with quad uses the set odd kernels", good, 1);
    status = ngb_dpi_run_quad_job(64, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair,
                                  odd_kernels, records, image, odd_image, 1, 2);
    check("blend quad job status", status, 0);
    check("blend quad pixel (20, 20) keeps the blend byte", image[20*64+20], 145);
    status = ngb_dpi_run_set_job(64, 64, 100, 0, 40, 0, 3, 128, 9, 1, 1, 2);
    check("element-wise blend quad job status", status, 0);
    good = 1;
    foreach (odd_image[i]) if (ngb_dpi_get_odd_byte(i) != odd_image[i]) good = 0;
    foreach (image[i]) if (ngb_dpi_get_image_byte(i) != image[i]) good = 0;
    check("element-wise blend quad job matches", good, 1);
    status = ngb_dpi_run_set_job(64, 64, 100, 0, 40, 0, 3, 128, 9, 1);
    good = 1;
    foreach (odd_image[i]) begin
      if (ngb_dpi_get_odd_byte(i) != 0 || ngb_dpi_trace_odd_sum(i) != 0) good = 0;
    end
    check("odd image is 0 without the quad argument", good, 1);
    status = ngb_dpi_run_quad_job(64, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair,
                                  odd_kernels, records, image, short_image, 0, 2);
    check("short odd image array is refused", status, -1);
    status = ngb_dpi_run_quad_job(48, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair,
                                  odd_kernels, records, image, odd_image, 0, 2);
    check("quad width 48 is a size error", status, 1);

    $display("test: thin mode");
    check("row bytes at W 64", ngb_dpi_bit_row_bytes(64), 8);
    check("row bytes at W 80", ngb_dpi_bit_row_bytes(80), 16);
    check("row bytes at W 256", ngb_dpi_bit_row_bytes(256), 32);
    check("pass bound 256 x 400", ngb_dpi_thin_pass_bound(256, 400), 2032);
    check("pass bound 80 x 80", ngb_dpi_thin_pass_bound(80, 80), 272);
    status = ngb_dpi_run_job(64, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair, records,
                             plain_image, 1);
    check("blend job before thin", status, 0);
    status = ngb_dpi_run_job(64, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair, records,
                             image, 1, 0, 0, 1, 150, 1, 15);
    check("blend thin job status", status, 0);
    good = 1;
    foreach (image[i]) if (image[i] != plain_image[i]) good = 0;
    check("thin job image equals the job with THIN clear", good, 1);
    check("thin job bit image bytes", ngb_dpi_get_bit_image_bytes(), 512);
    check("bit images as arrays", ngb_dpi_get_bit_images(binary, skeleton), 512);
    check("short bit image arrays are refused",
          ngb_dpi_get_bit_images(short_binary, short_skeleton), -1);

    // Binarize from the image and the records, e > 150 in foreground blocks
    good = 1;
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < 64; x++) begin
        ridge = records[(y/16)*4+x/16][7] && image[y*64+x] > 150;
        if (binary[y*8+x/8][x%8] != ridge) good = 0;
      end
    end
    check("binary bytes binarize the image", good, 1);
    ones = 0;
    foreach (binary[i]) if (binary[i] != 0) ones++;
    check("binary image has ridge bytes", ones > 0, 1);
    good = 1;
    foreach (binary[i]) begin
      if ((skeleton[i] & ~binary[i]) != 0) good = 0;
      if (i < 512 && (ngb_dpi_get_binary_byte(i) != binary[i] ||
                      ngb_dpi_get_skeleton_byte(i) != skeleton[i])) good = 0;
      if (i >= 512 && (binary[i] != 0 || skeleton[i] != 0)) good = 0;
    end
    check("skeleton within the binary image, getters match the arrays", good, 1);
    check("byte past the bit image reads 0", ngb_dpi_get_binary_byte(512), 0);
    thin_status = ngb_dpi_get_thin_status();
    check("passes are 2 n + 1 for n iterations run", ngb_dpi_get_thin_passes(),
          2 * (thin_status[3:0] + thin_status[8]) + 1);
    check("THIN_STATUS has only its fields", thin_status & ~32'h10F, 0);
    first_binary = binary;

    // MAX_ITER 0 gives the binary image back in two passes
    status = ngb_dpi_run_job(64, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair, records,
                             image, 1, 0, 0, 1, 150, 1, 0);
    check("MAX_ITER 0 job status", status, 0);
    void'(ngb_dpi_get_bit_images(binary, skeleton));
    check("MAX_ITER 0 binary image unchanged", binary == first_binary, 1);
    check("MAX_ITER 0 skeleton equals the binary image", skeleton == binary, 1);
    check("MAX_ITER 0 THIN_STATUS", ngb_dpi_get_thin_status(), 0);
    check("MAX_ITER 0 passes", ngb_dpi_get_thin_passes(), 2);

    // Element-wise and quad jobs keep the same bit images
    status = ngb_dpi_run_set_job(64, 64, 100, 0, 40, 0, 3, 128, 9, 1, 0, 0, 1, 150, 1, 0);
    check("element-wise thin job status", status, 0);
    good = 1;
    for (int i = 0; i < 512; i++) if (ngb_dpi_get_binary_byte(i) != first_binary[i]) good = 0;
    check("element-wise thin job binary image matches", good, 1);
    status = ngb_dpi_run_quad_job(64, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair,
                                  odd_kernels, records, image, odd_image, 1, 2, 1, 150, 1, 15);
    check("quad thin job status", status, 0);
    void'(ngb_dpi_get_bit_images(binary, skeleton));
    check("quad thin job binary image matches", binary == first_binary, 1);
    check("quad thin job keeps THIN_STATUS", ngb_dpi_get_thin_status(), thin_status);

    // THIN clear gives nothing
    status = ngb_dpi_run_job(64, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair, records,
                             image, 1);
    check("THIN clear job status", status, 0);
    check("THIN clear bit image bytes", ngb_dpi_get_bit_image_bytes(), 0);
    check("THIN clear binary byte", ngb_dpi_get_binary_byte(0), 0);
    check("THIN clear THIN_STATUS", ngb_dpi_get_thin_status(), 0);
    check("THIN clear passes", ngb_dpi_get_thin_passes(), 0);
    status = ngb_dpi_run_job(48, 64, 100, 0, 40, 0, 3, 128, 9, frame, kernels_pair, records,
                             image, 1, 0, 0, 1, 150, 1, 15);
    check("thin width 48 is a size error", status, 1);
    check("size error leaves no passes", ngb_dpi_get_thin_passes(), 0);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model DPI test failed");
    $finish;
  end

endmodule
