// Unit testbench AXI checks
package ngb_unit_axi_pkg;
  import ngb_pkg::*;
  import ngb_unit_pkg::*;

  localparam int AXI_BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int AXI_PAGE_BYTES = 4096;
  localparam int AXI_MAX_LENGTH = 15;

  // Check the fixed attributes, alignment and page of one burst address. The values are
  // spelled out, not taken from the design's constants, so a wrong constant is caught.
  function automatic void check_axi_address(
      input ngb_unit_errors errors, input longint cycle, input string channel,
      input logic [AXI_ADDR_WIDTH-1:0] address, input logic [AXI_LEN_WIDTH-1:0] length,
      input logic [2:0] size, input logic [1:0] burst, input logic [3:0] cache,
      input logic [2:0] protection, input logic [AXI_ID_WIDTH-1:0] id);
    if (32'(length) > AXI_MAX_LENGTH) begin
      errors.add_at(cycle, {channel, "LEN above 15"});
    end
    if (size != 3'd3 || burst != 2'b01 || cache != 4'b0011 || protection != 3'd0 || id != '0) begin
      errors.add_at(cycle, {channel, " attributes"});
    end
    if (address[2:0] != 0) begin
      errors.add_at(cycle, {channel, "ADDR not aligned"});
    end
    if (32'(address[11:0]) + (32'(length) + 1) * AXI_BEAT_BYTES > AXI_PAGE_BYTES) begin
      errors.add_at(cycle, "burst crosses 4 KB");
    end
  endfunction

  // Check that an address stays put from VALID until READY
  class ngb_unit_axi_hold;
    string channel;
    logic waiting;
    logic [AXI_ADDR_WIDTH-1:0] address;
    logic [AXI_LEN_WIDTH-1:0] length;

    function new(input string channel_name);
      channel = channel_name;
      waiting = 1'b0;
    endfunction

    function void clear();
      waiting = 1'b0;
    endfunction

    // Compare with the address held since the last edge, then take this edge's
    function void check(input ngb_unit_errors errors, input longint cycle, input logic valid,
                        input logic ready, input logic [AXI_ADDR_WIDTH-1:0] next_address,
                        input logic [AXI_LEN_WIDTH-1:0] next_length);
      if (waiting && !valid) begin
        errors.add_at(cycle, {channel, "VALID dropped before ", channel, "READY"});
      end
      if (waiting && valid && (next_address != address || next_length != length)) begin
        errors.add_at(cycle, {channel, " payload changed before ", channel, "READY"});
      end
      waiting = valid && !ready;
      address = next_address;
      length  = next_length;
    endfunction
  endclass

endpackage
