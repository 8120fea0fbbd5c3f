`timescale 1ns / 1ps

module kpu_clkgen_model #(
    parameter integer NUM_CORES = 128
) (
    input  logic                   clk,
    input  logic [NUM_CORES*8-1:0] m_clk_ratio,
    output logic [  NUM_CORES-1:0] m_clk_ack,
    input  logic [  NUM_CORES-1:0] core_clk_en,
    input  logic [  NUM_CORES-1:0] core_skip
);

  // GENERATOR STATE
  int settle_cycles = 3;
  logic [7:0] presented[NUM_CORES];
  int running[NUM_CORES];
  int since_change[NUM_CORES];
  bit acked[NUM_CORES];
  bit ack_held_low[NUM_CORES];  // outside the generator's contract
  longint unsigned enabled_count[NUM_CORES];
  longint unsigned skip_count[NUM_CORES];

  initial begin
    m_clk_ack = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      presented[c] = 'x;
      running[c] = 0;
      since_change[c] = 0;
      acked[c] = 1'b0;
      ack_held_low[c] = 1'b0;
      enabled_count[c] = 0;
      skip_count[c] = 0;
    end
  end

  // ACKNOWLEDGE
  // The acknowledge falls at the first edge that sees a new ratio and rises no
  // earlier than the second, so it is low for at least one cycle per change.
  // A settle time shortened while a change is pending ends that change at once.
  always @(posedge clk) begin
    int settle;
    settle = (settle_cycles < 2) ? 2 : settle_cycles;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (m_clk_ratio[c*8+:8] !== presented[c]) begin
        presented[c] = m_clk_ratio[c*8+:8];
        since_change[c] = 1;
        acked[c] = 1'b0;
        m_clk_ack[c] <= 1'b0;
      end else if (ack_held_low[c]) begin
        since_change[c] = 1;
        acked[c] = 1'b0;
        m_clk_ack[c] <= 1'b0;
      end else if (!acked[c]) begin
        since_change[c]++;
        if (since_change[c] >= settle) begin
          acked[c] = 1'b1;
          m_clk_ack[c] <= 1'b1;
          running[c] = int'(presented[c]);
        end
      end
      if (core_clk_en[c] === 1'b1) enabled_count[c]++;
      if (core_skip[c] === 1'b1) skip_count[c]++;
    end
  end

  // CONTROLS
  task automatic set_settle(input int cycles);
    settle_cycles = cycles;
  endtask

  // A held core never acknowledges. Clearing the hold acknowledges the
  // present ratio as after a change.
  task automatic hold_ack_low(input int core, input bit held);
    ack_held_low[core] = held;
  endtask

  function automatic int ratio_of(input int core);
    return running[core];
  endfunction

  function automatic longint unsigned enabled_cycles(input int core);
    return enabled_count[core];
  endfunction

  function automatic longint unsigned skip_cycles(input int core);
    return skip_count[core];
  endfunction

  task automatic clear_counts();
    for (int c = 0; c < NUM_CORES; c++) begin
      enabled_count[c] = 0;
      skip_count[c] = 0;
    end
  endtask

endmodule
