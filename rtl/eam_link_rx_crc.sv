// One 32-bit beat of the reflected IEEE 802.3 CRC as a parallel XOR network.
module eam_link_rx_crc
  import eam_pkg::*;
  import eam_link_rx_pkg::*;
(
    input  logic [ CRC_W-1:0] i_crc,
    input  logic [STUB_W-1:0] i_data,
    output logic [ CRC_W-1:0] o_crc
);

  localparam int IN_W = CRC_W + STUB_W;

  // ==========================================================================
  // NETWORK DERIVATION
  // ==========================================================================
  function automatic logic [CRC_W-1:0] reflect(input logic [CRC_W-1:0] value);
    logic [CRC_W-1:0] result;
    for (int index = 0; index < CRC_W; index++) begin
      result[index] = value[CRC_W-1-index];
    end
    return result;
  endfunction

  // Bytes least significant first and bits least significant first give data bit 0 first
  function automatic logic [CRC_W-1:0] serial_step(input logic [CRC_W-1:0] crc,
                                                   input logic [STUB_W-1:0] data);
    logic [CRC_W-1:0] state;
    logic feedback;
    state = crc;
    for (int index = 0; index < STUB_W; index++) begin
      feedback = state[0] ^ data[index];
      state = state >> 1;
      if (feedback) begin
        state = state ^ reflect(CRC_POLY);
      end
    end
    return state;
  endfunction

  // Row j lists the bits of {data, crc} that feed output bit j
  function automatic logic [CRC_W-1:0][IN_W-1:0] derive_masks();
    logic [CRC_W-1:0][IN_W-1:0] masks;
    logic [IN_W-1:0] basis;
    logic [CRC_W-1:0] response;
    for (int input_bit = 0; input_bit < IN_W; input_bit++) begin
      basis = IN_W'(1) << input_bit;
      response = serial_step(basis[CRC_W-1:0], basis[IN_W-1:CRC_W]);
      for (int output_bit = 0; output_bit < CRC_W; output_bit++) begin
        masks[output_bit][input_bit] = response[output_bit];
      end
    end
    return masks;
  endfunction

  localparam logic [CRC_W-1:0][IN_W-1:0] MASKS = derive_masks();

  // ==========================================================================
  // XOR NETWORK
  // ==========================================================================
  logic [IN_W-1:0] network_in;

  assign network_in = {i_data, i_crc};

  for (genvar output_bit = 0; output_bit < CRC_W; output_bit++) begin : g_bit
    assign o_crc[output_bit] = ^(MASKS[output_bit] & network_in);
  end

endmodule
