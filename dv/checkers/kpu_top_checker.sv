module kpu_top_checker #(
    parameter integer NUM_CORES   = 128,
    parameter integer NUM_PLANES  = 8,
    parameter integer NUM_SENSORS = 64,
    parameter bit     DROOP_UNIT  = 1'b1  // clear for a build without the droop unit
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_apb_psel,
    input logic                      s_apb_penable,
    input logic                      s_apb_pwrite,
    input logic [              15:0] s_apb_paddr,
    input logic [              31:0] s_apb_pwdata,
    input logic [               3:0] s_apb_pstrb,
    input logic [               2:0] s_apb_pprot,
    input logic [              31:0] s_apb_prdata,
    input logic                      s_apb_pready,
    input logic                      s_apb_pslverr,
    input logic                      irq,
    input logic                      prochot_n_i,
    input logic                      prochot_n_oe,
    input logic                      thermtrip_n,
    input logic [  NUM_PLANES*8-1:0] m_vr_vid,
    input logic [    NUM_PLANES-1:0] m_vr_req,
    input logic [    NUM_PLANES-1:0] m_vr_ack,
    input logic [    NUM_PLANES-1:0] vrhot_n_i,
    input logic [NUM_SENSORS*10-1:0] sensor_code,
    input logic [   NUM_SENSORS-1:0] sensor_toggle,
    input logic [   NUM_CORES*6-1:0] droop_margin,
    input logic [  NUM_CORES*16-1:0] activity,
    input logic [   NUM_CORES*8-1:0] m_clk_ratio,
    input logic [     NUM_CORES-1:0] m_clk_ack,
    input logic [     NUM_CORES-1:0] core_clk_en,
    input logic [     NUM_CORES-1:0] core_skip
);

  localparam logic [7:0] BOOT_RATIO = 8'd8;
  localparam logic [7:0] BOOT_VID = 8'h40;

  // The trip output shows at 6 cycles and every enable is low at 9.
  localparam int TRIP_TO_ENABLE = 3;

  // CYCLES SINCE RESET
  // Properties are held off until a reset has been seen, so that the random
  // start state is never judged. The gate sits in each antecedent, where it is
  // sampled with the signals.
  logic [3:0] run;
  logic seen_reset = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run <= '0;
      seen_reset <= 1'b1;
    end else if (run != '1) begin
      run <= run + 1'b1;
    end
  end

  wire live = seen_reset && rst_n;

  // RESET VALUES
  // A synchronous reset shows at the edge after rst_n is sampled low.
  a_reset_ratio :
  assert property (@(posedge clk) !rst_n |=> m_clk_ratio == {NUM_CORES{BOOT_RATIO}})
  else $error("m_clk_ratio not at the boot ratio after a reset edge");

  a_reset_enable :
  assert property (@(posedge clk) !rst_n |=> core_clk_en == '1 && core_skip == '0)
  else $error("core_clk_en or core_skip not at its reset value after a reset edge");

  a_reset_pins :
  assert property (@(posedge clk) !rst_n |=> !prochot_n_oe && thermtrip_n && !irq)
  else $error("prochot_n_oe, thermtrip_n or irq not at its reset value after a reset edge");

  a_reset_vr :
  assert property (@(posedge clk) !rst_n |=> m_vr_req == '0 && m_vr_vid == {NUM_PLANES{BOOT_VID}})
  else $error("regulator request or VID not at its reset value after a reset edge");

  a_reset_apb :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !s_apb_pslverr)
  else $error("APB pready or pslverr high while rst_n is low");

  // THERMAL TRIP
  a_trip_sticky :
  assert property (@(posedge clk) seen_reset && rst_n && !thermtrip_n |=> !thermtrip_n)
  else $error("thermtrip_n rose without a reset");

  a_trip_enables_low :
  assert property (@(posedge clk)
      live && run > TRIP_TO_ENABLE && !thermtrip_n && !$past(thermtrip_n, TRIP_TO_ENABLE)
      |-> core_clk_en == '0)
  else $error("a core enable is high %0d cycles after thermtrip_n fell", TRIP_TO_ENABLE);

  // DROOP
  a_no_skip :
  assert property (@(posedge clk) live && !DROOP_UNIT |-> core_skip == '0)
  else $error("core_skip high without a droop unit in the build");

  // APB
  a_slverr_with_ready :
  assert property (@(posedge clk) live && s_apb_pslverr |-> s_apb_pready)
  else $error("pslverr high without pready");

  a_prdata_idle :
  assert property (@(posedge clk)
      live && !(s_apb_psel && s_apb_penable && !s_apb_pwrite && s_apb_pready) |-> s_apb_prdata == '0)
  else $error("prdata not 0 while no read completes");

  // REGULATOR HANDSHAKE
  // The synchronizer takes two edges, so a request may start only once the
  // pin was seen low three samples earlier, after reset and after the last
  // request.
  localparam int ACK_TO_DROP = 6;

  logic [NUM_PLANES-1:0] ack_low_seen = '0;
  logic [NUM_PLANES-1:0] ack_low_q1 = '0;
  logic [NUM_PLANES-1:0] ack_low_q2 = '0;
  logic [NUM_PLANES-1:0] ack_pin_q1 = '1;
  logic [NUM_PLANES-1:0] ack_pin_q2 = '1;  // the sequencer's synchronized acknowledge

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_low_seen <= '0;
      ack_low_q1 <= '0;
      ack_low_q2 <= '0;
    end else begin
      ack_low_seen <= (ack_low_seen | (~m_vr_ack & ~m_vr_req)) & ~m_vr_req;
      ack_low_q1 <= ack_low_seen & ~m_vr_req;
      ack_low_q2 <= ack_low_q1 & ~m_vr_req;
    end
    ack_pin_q1 <= rst_n ? m_vr_ack : '1;
    ack_pin_q2 <= rst_n ? ack_pin_q1 : '1;
  end

  for (genvar z = 0; z < NUM_PLANES; z++) begin : g_plane
    int ack_high_count = 0;

    always_ff @(posedge clk)
      ack_high_count <= (rst_n && m_vr_req[z] && m_vr_ack[z]) ? ack_high_count + 1 : 0;

    a_vid_stable :
    assert property (@(posedge clk)
        live && run > 0 && m_vr_req[z] && $past(m_vr_req[z]) |-> $stable(m_vr_vid[z*8+:8]))
    else $error("plane %0d VID changed while its request was high", z);

    // The VID leads the request by one cycle, unless the synchronized
    // acknowledge is high in the cycle the VID shows, which holds the setup back.
    a_vid_held :
    assert property (@(posedge clk)
        live && run > 1 && !$stable(m_vr_vid[z*8+:8]) && !m_vr_req[z] && !ack_pin_q2[z] |=> $rose(m_vr_req[z]))
    else $error("plane %0d VID changed without a request starting", z);

    a_request_after_ack_low :
    assert property (@(posedge clk) live && run > 1 && $rose(m_vr_req[z]) |-> ack_low_q2[z])
    else $error("plane %0d request started before the acknowledge was seen low", z);

    a_request_drops :
    assert property (@(posedge clk) live && ack_high_count > ACK_TO_DROP |-> !m_vr_req[z])
    else $error("plane %0d request still high %0d cycles into the acknowledge", z, ACK_TO_DROP);
  end

  // KNOWN OUTPUTS
  a_known :
  assert property (@(posedge clk)
      seen_reset |-> !$isunknown({m_clk_ratio, core_clk_en, core_skip, prochot_n_oe, thermtrip_n, irq,
                   m_vr_req, m_vr_vid, s_apb_pready}))
  else $error("an output of the block is unknown");

endmodule

// Sizes come from the port widths, so the checker also binds to a
// synthesized netlist, which has no parameters.
bind kpu_top kpu_top_checker #(
    .NUM_CORES  ($bits(core_skip)),
    .NUM_PLANES ($bits(m_vr_req)),
    .NUM_SENSORS($bits(sensor_toggle))
) u_top_checker (.*);
