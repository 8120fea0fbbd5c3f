// Voltage sequencer of one plane, with its need and ceiling lookups and regulator handshake.
module kpu_dvfs_plane #(
    parameter integer CORES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire tick,

    // accepted table and active configuration
    input wire [127:0] table_vid,
    input wire [127:0] table_ratio,
    input wire [ 15:0] cfg_dvfs_hold,
    input wire [ 15:0] cfg_dvfs_timeout,
    input wire         sts_vr_timeout,

    // the plane's cores
    input wire [        7:0] need_ratio,
    input wire [  CORES-1:0] core_settled,
    input wire [CORES*8-1:0] m_clk_ratio,

    // regulator, acknowledge already synchronized
    output wire [7:0] m_vr_vid,
    output wire       m_vr_req,
    input  wire       vr_ack,

    output wire [ 7:0] ceiling,
    output wire        ceiling_top,     // ceiling cannot rise
    output wire [ 7:0] top_ratio,       // accepted point 15
    output wire [ 7:0] ack_vid,
    output wire [31:0] plane_state,
    output wire        evt_vr_timeout,
    output wire        evt_raised,
    output wire        evt_lowered
);

  `include "kpu_defs.vh"

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_BOOT_WAIT = 3'd0;
  localparam [STATE_W-1:0] ST_BOOT_REQ = 3'd1;
  localparam [STATE_W-1:0] ST_IDLE = 3'd2;
  localparam [STATE_W-1:0] ST_RAISE = 3'd3;
  localparam [STATE_W-1:0] ST_LOWER_CLAMP = 3'd4;
  localparam [STATE_W-1:0] ST_LOWER_REQ = 3'd5;
  localparam [STATE_W-1:0] ST_RELEASE_WAIT = 3'd6;
  localparam [STATE_W-1:0] ST_FAULT = 3'd7;

  localparam integer AGE_W = 2;
  localparam [AGE_W-1:0] AGE_SETTLED = 2'd3;  // ceiling old enough for the core check
  localparam integer CLAMP_W = 2;
  localparam [CLAMP_W-1:0] CLAMP_CYCLES = 2'd2;

  integer need_point;
  integer ceiling_point;
  genvar core;

  reg [    VID_W-1:0] safe_vid_reg;
  reg                 booted_reg;

  // NEED LOOKUP
  // The accepted table is monotone, so the points that cover the need form
  // a run that ends at point 15, and the lowest of them is the run's first.
  reg [VF_POINTS-1:0] covers;
  reg [    VID_W-1:0] need_vid_next;
  reg [    VID_W-1:0] need_vid_reg;

  always @(*) begin
    for (need_point = 0; need_point < VF_POINTS; need_point = need_point + 1) begin
      covers[need_point] = table_ratio[need_point*RATIO_W+:RATIO_W] >= need_ratio;
    end

    need_vid_next = covers[VF_POINTS-1] ? {VID_W{1'b0}} : table_vid[(VF_POINTS-1)*VID_W+:VID_W];
    if (covers[0]) begin
      need_vid_next = need_vid_next | table_vid[0+:VID_W];
    end
    for (need_point = 1; need_point < VF_POINTS; need_point = need_point + 1) begin
      if (covers[need_point] && !covers[need_point-1]) begin
        need_vid_next = need_vid_next | table_vid[need_point*VID_W+:VID_W];
      end
    end
  end

  // CEILING LOOKUP
  // The points at or below the safe VID form a run that starts at point 0,
  // and the highest of them is the run's last.
  reg [VF_POINTS-1:0] allowed;
  reg [  RATIO_W-1:0] table_ceiling;
  reg [  RATIO_W-1:0] ceiling_next;
  reg [  RATIO_W-1:0] ceiling_reg;

  always @(*) begin
    for (ceiling_point = 0; ceiling_point < VF_POINTS; ceiling_point = ceiling_point + 1) begin
      allowed[ceiling_point] = table_vid[ceiling_point*VID_W+:VID_W] <= safe_vid_reg;
    end

    table_ceiling = allowed[VF_POINTS-1] ? table_ratio[(VF_POINTS-1)*RATIO_W+:RATIO_W] :
        {RATIO_W{1'b0}};
    for (ceiling_point = 0; ceiling_point < VF_POINTS - 1; ceiling_point = ceiling_point + 1) begin
      if (allowed[ceiling_point] && !allowed[ceiling_point+1]) begin
        table_ceiling = table_ceiling | table_ratio[ceiling_point*RATIO_W+:RATIO_W];
      end
    end

    ceiling_next = (booted_reg && allowed[0]) ? table_ceiling : BOOT_RATIO;
  end

  wire               ceiling_moves = ceiling_next != ceiling_reg;

  // CEILING AT THE TOP
  // Registered with the ceiling from the same table, so the resolver sees
  // the flag, the point 15 ratio and the ceiling change together.
  wire [RATIO_W-1:0] top_ratio_next = table_ratio[(VF_POINTS-1)*RATIO_W+:RATIO_W];
  reg                ceiling_top_reg;
  reg  [RATIO_W-1:0] top_ratio_reg;

  // CORE CHECK
  // One registered stage: every core acknowledged, outside its ignore
  // window and at or below the ceiling register.
  wire [  CORES-1:0] core_fits;
  reg                plane_fits_reg;
  reg  [  AGE_W-1:0] ceiling_age_reg;

  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      assign core_fits[core] = core_settled[core] &&
          (m_clk_ratio[core*RATIO_W+:RATIO_W] <= ceiling_reg);
    end
  endgenerate

  // A new ceiling reaches m_clk_ratio two cycles after the ceiling register
  // and the core check one cycle later, so the check only counts once the
  // ceiling has held for three cycles and is not about to move.
  wire fits = plane_fits_reg && (ceiling_age_reg == AGE_SETTLED) && !ceiling_moves;

  always @(posedge clk) begin
    if (!rst_n) begin
      need_vid_reg    <= BOOT_VID;
      ceiling_reg     <= BOOT_RATIO;
      plane_fits_reg  <= 1'b0;
      ceiling_age_reg <= {AGE_W{1'b0}};
    end else begin
      need_vid_reg   <= need_vid_next;
      ceiling_reg    <= ceiling_next;
      plane_fits_reg <= &core_fits;
      if (ceiling_moves) begin
        ceiling_age_reg <= {AGE_W{1'b0}};
      end else if (ceiling_age_reg != AGE_SETTLED) begin
        ceiling_age_reg <= ceiling_age_reg + 1'b1;
      end
    end
  end

  // SEQUENCER
  reg  [STATE_W-1:0] state_reg;
  reg  [  VID_W-1:0] ack_vid_reg;
  reg  [  VID_W-1:0] target_vid_reg;
  reg  [  VID_W-1:0] vid_reg;
  reg                setup_reg;  // VID presented, request due next cycle
  reg                req_reg;
  reg  [WIDTH_W-1:0] ticks_reg;  // hold or timeout ticks in this state
  reg  [WIDTH_W-1:0] wait_ticks_reg;  // ticks a high acknowledge has held requests back
  reg  [CLAMP_W-1:0] clamp_reg;
  reg                fault_reg;
  reg                cleared_wait_reg;  // fault state has seen VR_TIMEOUT set
  reg                timeout_event_reg;
  reg                raised_event_reg;
  reg                lowered_event_reg;

  wire [WIDTH_W-1:0] ticks_run = (&ticks_reg) ? ticks_reg : ticks_reg + 1'b1;
  wire               hold_done = ticks_run >= cfg_dvfs_hold;

  // WAIT FOR A LOW ACKNOWLEDGE
  // The count has its own register, so the lowering hold in idle never sees
  // it. It holds while no request waits, so a need that falls and rises again
  // or an abandoned lowering does not restart it under a high acknowledge.
  wire               request_waiting = (state_reg == ST_BOOT_WAIT) || (state_reg == ST_LOWER_CLAMP) ||
      ((state_reg == ST_IDLE) && (setup_reg || (need_vid_reg > ack_vid_reg)));
  wire               ack_blocks = request_waiting && vr_ack;
  wire               low_wait_state = (state_reg == ST_BOOT_WAIT) || (state_reg == ST_IDLE) ||
      (state_reg == ST_LOWER_CLAMP);

  // No saturation: a waiting request times out once the count reaches
  // DVFS_TIMEOUT, so the register never passes 65,534.
  wire [WIDTH_W-1:0] wait_now = tick ? wait_ticks_reg + 1'b1 : wait_ticks_reg;

  // The timeout is compared in every cycle, not only at a tick, so a commit
  // that lowers DVFS_TIMEOUT below the ticks already waited fires in the next
  // cycle. A count of 0 never times out, which makes a limit of 0 act as 1.
  // Both counts share the compare, selected by the state alone. The count
  // with and without this cycle's tick is compared from registers, and the
  // tick, which fans out to the whole chip, only picks the result.
  wire [WIDTH_W-1:0] limit_held = low_wait_state ? wait_ticks_reg : ticks_reg;
  wire [WIDTH_W-1:0] limit_ticked = low_wait_state ? wait_ticks_reg + 1'b1 : ticks_run;
  wire               up_held = (limit_held != {WIDTH_W{1'b0}}) && (limit_held >= cfg_dvfs_timeout);
  wire               up_ticked = (limit_ticked != {WIDTH_W{1'b0}}) &&
      (limit_ticked >= cfg_dvfs_timeout);
  wire               time_up = tick ? up_ticked : up_held;
  wire               wait_up = ack_blocks && time_up;
  wire [  VID_W-1:0] lowest_vid = (vid_reg < ack_vid_reg) ? vid_reg : ack_vid_reg;

  reg  [STATE_W-1:0] state_next;
  reg  [  VID_W-1:0] ack_vid_next;
  reg  [  VID_W-1:0] safe_vid_next;
  reg  [  VID_W-1:0] target_vid_next;
  reg  [  VID_W-1:0] vid_next;
  reg                setup_next;
  reg                req_next;
  reg                booted_next;
  reg  [WIDTH_W-1:0] ticks_next;
  reg  [WIDTH_W-1:0] wait_ticks_next;
  reg                cleared_wait_next;
  reg                timeout_event_next;
  reg                raised_event_next;
  reg                lowered_event_next;

  always @(*) begin
    state_next         = state_reg;
    ack_vid_next       = ack_vid_reg;
    safe_vid_next      = safe_vid_reg;
    target_vid_next    = target_vid_reg;
    vid_next           = vid_reg;
    setup_next         = 1'b0;
    req_next           = req_reg;
    booted_next        = booted_reg;
    ticks_next         = tick ? ticks_run : ticks_reg;
    wait_ticks_next    = wait_ticks_reg;
    cleared_wait_next  = 1'b0;
    timeout_event_next = 1'b0;
    raised_event_next  = 1'b0;
    lowered_event_next = 1'b0;

    case (state_reg)
      // A request decision only puts the VID on m_vr_vid. m_vr_req follows in
      // the next cycle if the synchronized acknowledge is still low, so the
      // regulator never samples a VID that is still moving. A stray
      // acknowledge in the setup cycle holds the request back.
      ST_BOOT_WAIT: begin
        ticks_next = {WIDTH_W{1'b0}};
        if (setup_reg) begin
          setup_next = vr_ack;
          if (!vr_ack) begin
            state_next = ST_BOOT_REQ;
            req_next   = 1'b1;
          end
        end else if (!vr_ack && fits) begin
          vid_next   = BOOT_VID;
          setup_next = 1'b1;
        end
      end

      ST_IDLE: begin
        if (setup_reg) begin
          setup_next = vr_ack;
          ticks_next = {WIDTH_W{1'b0}};
          if (!vr_ack) begin
            state_next = ST_RAISE;
            req_next   = 1'b1;
          end
        end else if (need_vid_reg > ack_vid_reg) begin
          ticks_next = {WIDTH_W{1'b0}};
          if (!vr_ack) begin
            vid_next   = need_vid_reg;
            setup_next = 1'b1;
          end
        end else if (tick) begin
          if (need_vid_reg == ack_vid_reg) begin
            ticks_next = {WIDTH_W{1'b0}};
          end else if (hold_done) begin
            state_next      = ST_LOWER_CLAMP;
            target_vid_next = need_vid_reg;
            safe_vid_next   = need_vid_reg;
            ticks_next      = {WIDTH_W{1'b0}};
          end
        end
      end

      // A need that rises once the target is on m_vr_vid no longer abandons
      // the lowering.
      ST_LOWER_CLAMP: begin
        ticks_next = {WIDTH_W{1'b0}};
        if (setup_reg) begin
          setup_next = vr_ack;
          if (!vr_ack) begin
            state_next = ST_LOWER_REQ;
            req_next   = 1'b1;
          end
        end else if (need_vid_reg > target_vid_reg) begin
          state_next    = ST_IDLE;
          safe_vid_next = ack_vid_reg;
        end else if ((clamp_reg == CLAMP_CYCLES) && fits && !vr_ack) begin
          vid_next   = target_vid_reg;
          setup_next = 1'b1;
        end
      end

      ST_BOOT_REQ, ST_RAISE, ST_LOWER_REQ: begin
        if (vr_ack) begin
          state_next         = ST_RELEASE_WAIT;
          ack_vid_next       = vid_reg;
          safe_vid_next      = vid_reg;
          req_next           = 1'b0;
          booted_next        = 1'b1;
          ticks_next         = {WIDTH_W{1'b0}};
          raised_event_next  = state_reg == ST_RAISE;
          lowered_event_next = state_reg == ST_LOWER_REQ;
        end else if (time_up) begin
          state_next         = ST_FAULT;
          ack_vid_next       = lowest_vid;
          safe_vid_next      = lowest_vid;
          req_next           = 1'b0;
          ticks_next         = {WIDTH_W{1'b0}};
          timeout_event_next = 1'b1;
        end
      end

      ST_RELEASE_WAIT: begin
        if (!vr_ack) begin
          state_next = booted_reg ? ST_IDLE : ST_BOOT_WAIT;
          ticks_next = {WIDTH_W{1'b0}};
        end else if (time_up) begin
          state_next         = ST_FAULT;
          ack_vid_next       = lowest_vid;
          safe_vid_next      = lowest_vid;
          ticks_next         = {WIDTH_W{1'b0}};
          timeout_event_next = 1'b1;
        end
      end

      default: begin
        // The status bit is set a cycle after the timeout event, so the fault
        // state waits to see it set before it takes a 0 as cleared.
        ticks_next        = {WIDTH_W{1'b0}};
        cleared_wait_next = cleared_wait_reg || sts_vr_timeout;
        if (cleared_wait_reg && !sts_vr_timeout) begin
          state_next        = ST_RELEASE_WAIT;
          cleared_wait_next = 1'b0;
        end
      end
    endcase

    // WAIT LIMIT
    // The limit wins over an abandon in the same cycle. The safe VID is the
    // acknowledged one in idle and the target in the clamp, so the ceiling
    // never rises here. The other timeouts find the count at 0, because a
    // request only goes out once the acknowledge is low.
    if (wait_up) begin
      state_next         = ST_FAULT;
      ack_vid_next       = safe_vid_reg;
      safe_vid_next      = safe_vid_reg;
      setup_next         = 1'b0;
      ticks_next         = {WIDTH_W{1'b0}};
      wait_ticks_next    = {WIDTH_W{1'b0}};
      timeout_event_next = 1'b1;
    end else if (!vr_ack) begin
      wait_ticks_next = {WIDTH_W{1'b0}};
    end else if (request_waiting) begin
      wait_ticks_next = wait_now;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= ST_BOOT_WAIT;
      ack_vid_reg       <= {VID_W{1'b0}};
      safe_vid_reg      <= {VID_W{1'b0}};
      target_vid_reg    <= {VID_W{1'b0}};
      vid_reg           <= BOOT_VID;
      setup_reg         <= 1'b0;
      req_reg           <= 1'b0;
      booted_reg        <= 1'b0;
      ticks_reg         <= {WIDTH_W{1'b0}};
      wait_ticks_reg    <= {WIDTH_W{1'b0}};
      clamp_reg         <= {CLAMP_W{1'b0}};
      fault_reg         <= 1'b0;
      ceiling_top_reg   <= 1'b1;
      top_ratio_reg     <= BOOT_RATIO;
      cleared_wait_reg  <= 1'b0;
      timeout_event_reg <= 1'b0;
      raised_event_reg  <= 1'b0;
      lowered_event_reg <= 1'b0;
    end else begin
      state_reg         <= state_next;
      ack_vid_reg       <= ack_vid_next;
      safe_vid_reg      <= safe_vid_next;
      target_vid_reg    <= target_vid_next;
      vid_reg           <= vid_next;
      setup_reg         <= setup_next;
      req_reg           <= req_next;
      booted_reg        <= booted_next;
      ticks_reg         <= ticks_next;
      wait_ticks_reg    <= wait_ticks_next;
      fault_reg         <= state_next == ST_FAULT;
      ceiling_top_reg   <= (ceiling_next >= top_ratio_next) || (state_next == ST_FAULT);
      top_ratio_reg     <= top_ratio_next;
      cleared_wait_reg  <= cleared_wait_next;
      timeout_event_reg <= timeout_event_next;
      raised_event_reg  <= raised_event_next;
      lowered_event_reg <= lowered_event_next;
      if (state_next != ST_LOWER_CLAMP || state_reg != ST_LOWER_CLAMP) begin
        clamp_reg <= {CLAMP_W{1'b0}};
      end else if (clamp_reg != CLAMP_CYCLES) begin
        clamp_reg <= clamp_reg + 1'b1;
      end
    end
  end

  // OUTPUTS
  assign m_vr_vid = vid_reg;
  assign m_vr_req = req_reg;
  assign ceiling = ceiling_reg;
  assign ceiling_top = ceiling_top_reg;
  assign top_ratio = top_ratio_reg;
  assign ack_vid = ack_vid_reg;
  assign evt_vr_timeout = timeout_event_reg;
  assign evt_raised = raised_event_reg;
  assign evt_lowered = lowered_event_reg;
  assign plane_state = {3'b000, fault_reg, 1'b0, state_reg, ceiling_reg, safe_vid_reg, ack_vid_reg};

endmodule
