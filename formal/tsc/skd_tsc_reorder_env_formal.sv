// Reset and arrival stage shared by the reorder buffer's formal harnesses.
module skd_tsc_reorder_env_formal #(
    parameter KEY_W = 6
) (
    input logic clk,
    input logic rst_in,

    // INPUTS OF THE BUFFER
    input logic             s_valid,
    input logic [KEY_W-1:0] s_key,
    input logic             s_payload,
    input logic             s_gate,
    input logic [KEY_W-1:0] watermark,
    input logic             gate_active,
    input logic [KEY_W-1:0] gate_end_key,

    // RESET
    output logic first,
    output logic second,  // the cycle after reset, with the environment registers unknown
    output logic rst,

    // RECORD AT THE CELLS
    output logic             arrive_valid,
    output logic [KEY_W-1:0] arrive_key,
    output logic             arrive_payload,
    output logic             arrive_gate,

    // ENVIRONMENT OF THE CYCLE BEFORE
    output logic [KEY_W-1:0] watermark_before,
    output logic [KEY_W-1:0] gate_end_before,
    output logic             gate_before
);

  // RESET
  logic start = 1'b1;
  always_ff @(posedge clk) begin
    start  <= 1'b0;
    second <= start;
  end
  assign first = start;
  assign rst   = start || rst_in;

  // ARRIVAL AT THE CELLS
  // A record is inserted a cycle after it is presented, against the watermark
  // and gate of the insert cycle, so the arrival contract of a harness applies
  // to the record one cycle after the inputs carried it.
  always_ff @(posedge clk) begin
    arrive_valid   <= s_valid && !rst;
    arrive_key     <= s_key;
    arrive_payload <= s_payload;
    arrive_gate    <= s_gate;
  end

  // ENVIRONMENT OF THE CYCLE BEFORE
  always_ff @(posedge clk) begin
    watermark_before <= watermark;
    gate_end_before  <= gate_end_key;
    gate_before      <= gate_active;
  end

endmodule
