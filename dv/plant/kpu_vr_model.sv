`timescale 1ns / 1ps

module kpu_vr_model #(
    parameter integer NUM_PLANES = 8
) (
    input  logic                    clk,
    input  logic [NUM_PLANES*8-1:0] m_vr_vid,
    input  logic [  NUM_PLANES-1:0] m_vr_req,
    output logic [  NUM_PLANES-1:0] m_vr_ack,
    output logic [  NUM_PLANES-1:0] vrhot_n_i
);

  localparam real PIN_OFFSET = 0.3;
  localparam int ACK_NORMAL = 0;
  localparam int ACK_STUCK_HIGH = 1;
  localparam int ACK_NEVER = 2;

  // REGULATOR STATE
  int vid[NUM_PLANES];
  int ack_mode[NUM_PLANES];
  int step_count[NUM_PLANES];
  int drop_count[NUM_PLANES];
  bit ack_state[NUM_PLANES];
  int slew_cycles_per_step = 2;
  int ack_drop_cycles = 2;

  // PIN DRIVE
  // Each plane's pins are driven by processes of their own. Verilator keeps
  // only the last of several intra-assignment delays on one vector within a
  // time step.
  bit ack_due[NUM_PLANES];
  bit vrhot_due[NUM_PLANES];
  int unsigned ack_updates[NUM_PLANES];
  int unsigned vrhot_updates[NUM_PLANES];
  logic ack_pin[NUM_PLANES];
  logic vrhot_pin[NUM_PLANES];

  for (genvar g = 0; g < NUM_PLANES; g++) begin : g_pin
    assign m_vr_ack[g] = ack_pin[g];
    assign vrhot_n_i[g] = vrhot_pin[g];

    always @(ack_updates[g]) #(PIN_OFFSET) ack_pin[g] <= ack_due[g];
    always @(vrhot_updates[g]) #(PIN_OFFSET) vrhot_pin[g] <= vrhot_due[g];
  end

  initial begin
    for (int z = 0; z < NUM_PLANES; z++) begin
      ack_pin[z] = 1'b0;
      vrhot_pin[z] = 1'b1;
      ack_due[z] = 1'b0;
      vrhot_due[z] = 1'b1;
      ack_updates[z] = 0;
      vrhot_updates[z] = 0;
      vid[z] = 'h40;
      ack_mode[z] = ACK_NORMAL;
      step_count[z] = 0;
      drop_count[z] = 0;
      ack_state[z] = 1'b0;
    end
  end

  task automatic drive_ack(input int z, input bit value);
    if (ack_state[z] != value) begin
      ack_state[z] = value;
      ack_due[z] = value;
      ack_updates[z]++;
    end
  endtask

  // SLEW AND HANDSHAKE
  // A request that falls before the acknowledge leaves the output where the
  // slew stopped, as an aborted transition would.
  always @(posedge clk) begin
    for (int z = 0; z < NUM_PLANES; z++) begin
      int target;
      target = int'(m_vr_vid[z*8+:8]);
      case (ack_mode[z])
        ACK_STUCK_HIGH: drive_ack(z, 1'b1);
        ACK_NEVER: begin
          drive_ack(z, 1'b0);
          if (m_vr_req[z] === 1'b1) slew_step(z, target);
        end
        default: begin
          if (m_vr_req[z] === 1'b1) begin
            drop_count[z] = 0;
            if (!ack_state[z]) begin
              if (vid[z] == target) drive_ack(z, 1'b1);
              else slew_step(z, target);
            end
          end else if (ack_state[z]) begin
            drop_count[z]++;
            if (drop_count[z] >= ack_drop_cycles) begin
              drop_count[z] = 0;
              drive_ack(z, 1'b0);
            end
          end else begin
            step_count[z] = 0;
          end
        end
      endcase
    end
  end

  task automatic slew_step(input int z, input int target);
    step_count[z]++;
    if (step_count[z] >= slew_cycles_per_step) begin
      step_count[z] = 0;
      if (vid[z] < target) vid[z]++;
      else if (vid[z] > target) vid[z]--;
    end
  endtask

  // CONTROLS
  task automatic set_vrhot(input int z, input bit asserted);
    vrhot_due[z] = ~asserted;
    vrhot_updates[z]++;
  endtask

  task automatic set_vid(input int z, input int value);
    vid[z] = value & 'hFF;
  endtask

  task automatic set_slew(input int cycles_per_step);
    slew_cycles_per_step = (cycles_per_step < 0) ? 0 : cycles_per_step;
  endtask

  task automatic set_ack_drop(input int cycles);
    ack_drop_cycles = cycles;
  endtask

  task automatic set_ack_stuck(input int z, input int mode);
    ack_mode[z] = mode;
  endtask

  function automatic int vid_of(input int z);
    return vid[z];
  endfunction

endmodule
