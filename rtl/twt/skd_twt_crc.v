// One byte of the CRC-32 of IEEE 802.3 (reflected polynomial 0xEDB88320),
// without the initial value and the final inversion, which the framer and
// the parser apply.
module skd_twt_crc (
    input  wire [31:0] crc_in,
    input  wire [ 7:0] data,
    output wire [31:0] crc_out
);

  localparam [31:0] POLY = 32'hEDB88320;

  function automatic [31:0] crc_byte(input [31:0] crc, input [7:0] byte_value);
    integer bit_index;
    reg [31:0] state;
    begin
      state = crc ^ {24'd0, byte_value};
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        state = state[0] ? ((state >> 1) ^ POLY) : (state >> 1);
      end
      crc_byte = state;
    end
  endfunction

  assign crc_out = crc_byte(crc_in, data);

endmodule
