// Ningbo-GFB coefficient-file pool coverage
module ngb_tb_cover_pool
  import ngb_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               start,
    input logic                               abort_command,
    input logic                               blend,
    input logic                               assign_valid,
    input kernel_tag_t                        assign_tag,
    input logic                               assign_ready,
    input logic        [POOL_INDEX_WIDTH-1:0] assign_file,
    input logic        [      POOL_FILES-1:0] release_files,
    input logic        [      POOL_FILES-1:0] file_valid
);

  // Ways an assignment is served
  localparam int ACTION_REUSED = 0;
  localparam int ACTION_LOADED = 1;

  //---------------------------------------------------------------------------
  // Covergroups
  //---------------------------------------------------------------------------
  covergroup cover_pool with function sample (int file, int action);
    cp_file: coverpoint file {bins file[] = {[0 : POOL_FILES - 1]};}
    cp_action: coverpoint action {bins reused = {ACTION_REUSED}; bins loaded = {ACTION_LOADED};}
  endgroup

  covergroup cover_pool_state with function sample (int files_in_use, bit abort_loading);
    cp_in_use: coverpoint files_in_use {
      bins in_use_1 = {1}; bins in_use_2 = {2}; bins in_use_3 = {3}; bins in_use_4 = {4};
    }
    cp_abort_loading: coverpoint abort_loading {bins abort_loading = {1};}
  endgroup

  cover_pool pool_cover = new();
  cover_pool_state pool_state_cover = new();

  //---------------------------------------------------------------------------
  // Sampling
  //---------------------------------------------------------------------------
  // Tag and count of each file as the ports show them
  kernel_tag_t tags_r[POOL_FILES];
  logic [POOL_FILES-1:0] resident_r;
  int counts_r[POOL_FILES];

  function automatic int files_in_use();
    int used = 0;
    for (int f = 0; f < POOL_FILES; f++) if (counts_r[f] > 0) used++;
    return used;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || start) begin
      resident_r <= '0;
      for (int f = 0; f < POOL_FILES; f++) counts_r[f] <= 0;
    end else if (blend) begin
      int counts[POOL_FILES];
      for (int f = 0; f < POOL_FILES; f++) counts[f] = counts_r[f];

      // Sample an ABORT while a file loads
      if (abort_command) pool_state_cover.sample(0, (resident_r & ~file_valid) != 0);

      // Count releases
      for (int f = 0; f < POOL_FILES; f++) begin
        if (release_files[f]) begin
          if (counts[f] == 0)
            $display("cover monitor: pool file %0d released with a count of zero", f);
          else counts[f]--;
        end
      end

      // Sample an assignment, reused when the file already holds its tag
      if (assign_valid && assign_ready) begin
        bit reused;
        reused = resident_r[assign_file] && tags_r[assign_file] == assign_tag;
        pool_cover.sample(assign_file, reused ? ACTION_REUSED : ACTION_LOADED);
        if (!reused && counts[assign_file] != 0)
          $display(
              "cover monitor: pool file %0d given a new tag with a count of %0d",
              assign_file,
              counts[assign_file]
          );
        tags_r[assign_file] <= assign_tag;
        resident_r[assign_file] <= 1'b1;
        counts[assign_file]++;
      end
      for (int f = 0; f < POOL_FILES; f++) counts_r[f] <= counts[f];
      if (files_in_use() > 0) pool_state_cover.sample(files_in_use(), 1'b0);
    end
  end

endmodule

// Bind the pool monitor to the kernel bank's pool ports
bind ngb_engine ngb_tb_cover_pool pool_monitor (
    .clk          (i_clk),
    .rst_n        (i_rst_n),
    .start        (u_kbank.i_start),
    .abort_command(u_csr.o_abort),
    .blend        (u_kbank.i_blend),
    .assign_valid (u_kbank.i_assign_valid),
    .assign_tag   (u_kbank.i_assign_tag),
    .assign_ready (u_kbank.o_assign_ready),
    .assign_file  (u_kbank.o_assign_file),
    .release_files(u_kbank.i_release),
    .file_valid   (u_kbank.o_file_valid)
);
