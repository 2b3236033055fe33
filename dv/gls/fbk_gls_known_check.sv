// Control outputs known from the first clock edge after reset assertion
module fbk_gls_known_check (
  input logic clk_i,
  input logic rst_ni,
  input logic s_axis_tready_o,
  input logic m_axis_tvalid_o,
  input logic m_axis_tlast_o,
  input logic pready_o,
  input logic pslverr_o,
  input logic s_axi_awready_o,
  input logic s_axi_wready_o,
  input logic s_axi_bvalid_o,
  input logic irq_o
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned NUM_OUTPUTS = 9;
  localparam int unsigned MAX_REPORTS = 10;
  localparam string OUTPUT_NAMES[NUM_OUTPUTS] = '{
      "s_axis_tready_o",
      "m_axis_tvalid_o",
      "m_axis_tlast_o",
      "pready_o",
      "pslverr_o",
      "s_axi_awready_o",
      "s_axi_wready_o",
      "s_axi_bvalid_o",
      "irq_o"
  };

  logic [NUM_OUTPUTS-1:0] outputs;
  bit                     reset_seen;
  longint unsigned        edges_checked;
  longint unsigned        edges_unknown;
  longint unsigned        unknown_count[NUM_OUTPUTS];
  realtime                first_unknown[NUM_OUTPUTS];
  realtime                last_unknown[NUM_OUTPUTS];

  // Bit NUM_OUTPUTS-1-i is OUTPUT_NAMES[i]
  assign outputs = {
    s_axis_tready_o,
    m_axis_tvalid_o,
    m_axis_tlast_o,
    pready_o,
    pslverr_o,
    s_axi_awready_o,
    s_axi_wready_o,
    s_axi_bvalid_o,
    irq_o
  };

  always @(negedge rst_ni) reset_seen = 1'b1;

  // Both edges, each with the values just before it. The rising edge sees
  // what the flops settled to, the falling edge the inputs that the
  // testbench changed in between.
  always @(posedge clk_i or negedge clk_i) begin
    if (reset_seen) edges_checked++;
  end

  a_known_rise: assert property (@(posedge clk_i) reset_seen |-> !$isunknown(outputs))
    else report_unknown($sampled(outputs), "rising");

  a_known_fall: assert property (@(negedge clk_i) reset_seen |-> !$isunknown(outputs))
    else report_unknown($sampled(outputs), "falling");

  // The tally is kept apart from the testbench's checks, so that the test's
  // own result still reads in the log. Every failure sets the exit status.
  function automatic void report_unknown(logic [NUM_OUTPUTS-1:0] value, string edge_name);
    string names;
    edges_unknown++;
    for (int unsigned i = 0; i < NUM_OUTPUTS; i++) begin
      if ($isunknown(value[NUM_OUTPUTS-1-i])) begin
        names = {names, " ", OUTPUT_NAMES[i]};
        if (unknown_count[i] == 0) first_unknown[i] = $realtime;
        last_unknown[i] = $realtime;
        unknown_count[i]++;
      end
    end
    if (edges_unknown <= MAX_REPORTS)
      $error("control output unknown at the %s clock edge:%s", edge_name, names);
    else if (edges_unknown == MAX_REPORTS + 1)
      $display("known outputs: further unknown edges are only counted");
  endfunction

  final begin
    $display("known outputs: %0d clock edges checked from reset assertion, %0d with an unknown control output",
             edges_checked, edges_unknown);
    for (int unsigned i = 0; i < NUM_OUTPUTS; i++) begin
      if (unknown_count[i] > 0)
        $display("known outputs: %s unknown at %0d edges, first at %0t, last at %0t", OUTPUT_NAMES[i],
                 unknown_count[i], first_unknown[i], last_unknown[i]);
    end
    if (edges_checked == 0) $error("known outputs: no clock edge was checked");
    else if (edges_unknown > 0) $error("known outputs: FAIL");
    else $display("known outputs: pass");
  end
endmodule
