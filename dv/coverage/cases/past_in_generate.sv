// The simulator Verilator keeps one $past register per module for a $past inside a generate loop, so each
// iteration reads the history of another. Both slots hold a constant after reset, so every check
// here must pass. Under Verilator 5.052, g_loop[1].a_loop_stable fires on the first edge after
// reset because it sees slot 0's value, while a_slot_stable_0 and a_slot_stable_1, written once
// per slot, pass. Run with: make -f dv/coverage/cases/cases.mk
module past_in_generate (
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic [7:0] info_o[2]
);

  logic [7:0] info_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q[0] <= 8'd3;
      info_q[1] <= 8'd7;
    end
  end

  assign info_o = info_q;

  // Form at fault
  for (genvar s = 0; s < 2; s++) begin : g_loop
    logic [7:0] info;

    assign info = info_o[s];

    a_loop_stable: assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(info))
    else $error("loop form, slot %0d: now %0d, past %0d", s, info, $past(info));
  end

  // Form used in the waveform unit
  logic [1:0][7:0] info_now;

  for (genvar s = 0; s < 2; s++) begin : g_copy
    assign info_now[s] = info_o[s];
  end

  a_slot_stable_0: assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(info_now[0]))
  else $error("per-slot form, slot 0: now %0d, past %0d", info_now[0], $past(info_now[0]));
  a_slot_stable_1: assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(info_now[1]))
  else $error("per-slot form, slot 1: now %0d, past %0d", info_now[1], $past(info_now[1]));

endmodule

module tb_past_in_generate;
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [7:0] info[2];

  always #5 clk = ~clk;

  past_in_generate u_case (
      .clk_i (clk),
      .rst_ni(rst_n),
      .info_o(info)
  );

  initial begin
    #1 rst_n = 1'b0;
    #21 rst_n = 1'b1;
    #100 $finish;
  end
endmodule
