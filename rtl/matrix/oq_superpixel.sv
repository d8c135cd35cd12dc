// =============================================================================
// oq_superpixel.sv : super-pixel packet slots and waiting group
// =============================================================================

module oq_superpixel
  import oq_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  oq_time_t                                        i_crossing,
    input  logic           [  SP_PIXELS-1:0]                i_discriminator,
    input  logic           [  SP_PIXELS-1:0][FINE_BITS-1:0] i_fine_time,
    input  logic                                            i_test_pulse,
    input  logic                                            i_cfg_we,
    input  logic           [2*SP_PIXELS-1:0]                i_cfg_data,
    output logic           [2*SP_PIXELS-1:0]                o_cfg_data,
    output logic                                            o_cfg_mismatch,
    output logic                                            o_state_mismatch,
    output logic                                            o_request,
    input  logic                                            i_grant,
    output oq_bus_packet_t                                  o_packet,
    output logic           [       HITS_W:0]                o_lost_hits
);

  localparam int N_SLOTS = 2;

  // A filling slot completes at this age even if a pixel of its hitmap is not
  // done. Every pixel is done 15 crossings after its hit, so only an upset in
  // a hitmap can make a slot wait that long.
  localparam int SLOT_TIMEOUT = TOT_MAX + 4;
  localparam int TIMER_W = $clog2(SLOT_TIMEOUT + 1);

  typedef logic [TIMER_W-1:0] timer_t;

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_FILLING = 2'd1,
    SLOT_READY   = 2'd2
  } slot_state_e;

  typedef struct packed {
    slot_state_e [N_SLOTS-1:0] slot;
    timer_t [N_SLOTS-1:0]      timer;
    logic                      older;
    logic                      waiting;
  } control_t;

  localparam int CONTROL_W = $bits(control_t);

  // ---------------------------------------------------------------------------
  // Pixels
  // ---------------------------------------------------------------------------

  logic [SP_PIXELS-1:0]                hit;
  logic [SP_PIXELS-1:0]                done;
  logic [SP_PIXELS-1:0]                lost;
  logic [SP_PIXELS-1:0]                release_pixel;
  logic [SP_PIXELS-1:0]                pixel_mismatch;
  logic [SP_PIXELS-1:0]                pixel_state_mismatch;
  logic [SP_PIXELS-1:0][ TOT_BITS-1:0] pixel_tot;
  logic [SP_PIXELS-1:0][FINE_BITS-1:0] pixel_fine;

  for (genvar p = 0; p < SP_PIXELS; p++) begin : g_pixel
    oq_pixel u_pixel (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_discriminator (i_discriminator[p]),
        .i_fine_time     (i_fine_time[p]),
        .i_test_pulse    (i_test_pulse),
        .i_cfg_we        (i_cfg_we),
        .i_cfg_mask      (i_cfg_data[2*p]),
        .i_cfg_tp_enable (i_cfg_data[2*p+1]),
        .o_cfg_mask      (o_cfg_data[2*p]),
        .o_cfg_tp_enable (o_cfg_data[2*p+1]),
        .o_cfg_mismatch  (pixel_mismatch[p]),
        .o_state_mismatch(pixel_state_mismatch[p]),
        .o_hit           (hit[p]),
        .o_done          (done[p]),
        .o_tot           (pixel_tot[p]),
        .o_fine_time     (pixel_fine[p]),
        .i_release       (release_pixel[p]),
        .o_lost          (lost[p])
    );
  end

  assign o_cfg_mismatch = |pixel_mismatch;

  // ---------------------------------------------------------------------------
  // Sample time stamp
  // ---------------------------------------------------------------------------

  // Pixels detect edges one cycle after sampling, so the time is held as well
  oq_time_t sample_crossing_r;

  always_ff @(posedge i_clk) begin
    sample_crossing_r <= i_crossing;
  end

  // ---------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------

  control_t                 control;
  control_t                 control_nxt;
  logic     [CONTROL_W-1:0] control_r;
  logic                     control_mismatch;

  oq_tmr_reg #(
      .WIDTH       (CONTROL_W),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_control (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (control_nxt),
      .o_value   (control_r),
      .o_mismatch(control_mismatch)
  );

  assign control = control_t'(control_r);

  assign o_state_mismatch = control_mismatch || (|pixel_state_mismatch);

  // ---------------------------------------------------------------------------
  // Slot and waiting-group data
  // ---------------------------------------------------------------------------

  oq_time_t     [ N_SLOTS-1:0]               slot_crossing_r;
  logic         [ N_SLOTS-1:0][HITMAP_W-1:0] slot_hitmap_r;
  oq_hit_data_t [ N_SLOTS-1:0]               slot_hit_data_r;
  oq_time_t                                  waiting_crossing_r;
  logic         [HITMAP_W-1:0]               waiting_hitmap_r;

  // ---------------------------------------------------------------------------
  // Send
  // ---------------------------------------------------------------------------

  logic         [ N_SLOTS-1:0]               slot_free;
  logic         [ N_SLOTS-1:0]               slot_ready;
  logic                                      send_slot;

  always_comb begin
    for (int i = 0; i < N_SLOTS; i++) begin
      slot_free[i]  = (control.slot[i] == SLOT_FREE);
      slot_ready[i] = (control.slot[i] == SLOT_READY);
    end
  end

  assign send_slot = (&slot_ready) ? control.older : slot_ready[1];
  assign o_request = |slot_ready;

  always_comb begin
    o_packet          = '0;
    o_packet.crossing = slot_crossing_r[send_slot];
    o_packet.hitmap   = slot_hitmap_r[send_slot];
    o_packet.hit_data = slot_hit_data_r[send_slot];
  end

  // ---------------------------------------------------------------------------
  // Completion and packing
  // ---------------------------------------------------------------------------

  // One packer serves both slots. When both complete together the older one
  // goes first and the other follows a cycle later, as its pixels hold. Only
  // pixels that are done are packed, which differs from the slot hitmap only
  // after a timeout. A done pixel has taken its fine time at the edge that
  // accepted its hit, one edge before it can be done at the earliest.
  logic         [ N_SLOTS-1:0] slot_filling;
  logic         [ N_SLOTS-1:0] slot_timeout;
  logic         [ N_SLOTS-1:0] slot_complete;
  logic                        complete;
  logic                        complete_slot;
  logic         [HITMAP_W-1:0] complete_hitmap;
  logic                        complete_empty;
  oq_hit_data_t                packed_hit_data;

  always_comb begin
    for (int i = 0; i < N_SLOTS; i++) begin
      slot_filling[i] = (control.slot[i] == SLOT_FILLING);
      slot_timeout[i] = (control.timer[i] >= timer_t'(SLOT_TIMEOUT));
      slot_complete[i] = slot_filling[i] && (((slot_hitmap_r[i] & ~done) == '0) || slot_timeout[i]);
    end
  end

  assign complete        = |slot_complete;
  assign complete_slot   = (&slot_complete) ? control.older : slot_complete[1];
  assign complete_hitmap = slot_hitmap_r[complete_slot] & done;
  assign complete_empty  = (complete_hitmap == '0);

  always_comb begin
    logic [SP_PIXELS-1:0][HITS_W-1:0] position;
    logic [   HITS_W-1:0]             count;

    count = '0;
    for (int p = 0; p < SP_PIXELS; p++) begin
      position[p] = count;
      count       = count + HITS_W'(complete_hitmap[p]);
    end

    packed_hit_data = '0;
    for (int k = 0; k < SP_PIXELS; k++) begin
      for (int p = k; p < SP_PIXELS; p++) begin
        if (complete_hitmap[p] && (position[p] == HITS_W'(k))) begin
          packed_hit_data[k].tot  = packed_hit_data[k].tot | pixel_tot[p];
          packed_hit_data[k].fine = packed_hit_data[k].fine | pixel_fine[p];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group placement
  // ---------------------------------------------------------------------------

  logic               group;
  logic               take_waiting;
  logic               waiting_slot;
  logic [N_SLOTS-1:0] free_after_waiting;
  logic               open_new;
  logic               new_slot;
  logic               wait_new;
  logic               lose_new;

  assign group        = |hit;
  assign take_waiting = control.waiting && (|slot_free);
  assign waiting_slot = !slot_free[0];

  always_comb begin
    free_after_waiting = slot_free;
    if (take_waiting) begin
      free_after_waiting[waiting_slot] = 1'b0;
    end
  end

  assign open_new = group && (|free_after_waiting);
  assign new_slot = !free_after_waiting[0];
  assign wait_new = group && !(|free_after_waiting) && (!control.waiting || take_waiting);
  assign lose_new = group && !(|free_after_waiting) && control.waiting && !take_waiting;

  // ---------------------------------------------------------------------------
  // Orphans
  // ---------------------------------------------------------------------------

  // A done pixel that no filling slot or waiting group holds can only come
  // from an upset in a hitmap. It is released at once and its hit is lost.
  logic [SP_PIXELS-1:0] held;
  logic [SP_PIXELS-1:0] orphan;

  always_comb begin
    held = control.waiting ? waiting_hitmap_r : '0;
    for (int i = 0; i < N_SLOTS; i++) begin
      if (slot_filling[i]) begin
        held = held | slot_hitmap_r[i];
      end
    end
  end

  assign orphan = done & ~held;

  // A lost group is released in its hit cycle, so its pixels never count and
  // re-arm once they see their discriminator low
  assign release_pixel = (complete ? complete_hitmap : '0) | (lose_new ? hit : '0) | orphan;

  // ---------------------------------------------------------------------------
  // Next control state
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [N_SLOTS-1:0] opened;
    logic [N_SLOTS-1:0] occupied;

    control_nxt = control;
    opened      = '0;

    if (i_grant && o_request) begin
      control_nxt.slot[send_slot] = SLOT_FREE;
    end

    if (complete) begin
      control_nxt.slot[complete_slot] = complete_empty ? SLOT_FREE : SLOT_READY;
    end

    if (take_waiting) begin
      control_nxt.slot[waiting_slot] = SLOT_FILLING;
      opened[waiting_slot]           = 1'b1;
    end

    if (open_new) begin
      control_nxt.slot[new_slot] = SLOT_FILLING;
      opened[new_slot]           = 1'b1;
    end

    control_nxt.waiting = (control.waiting && !take_waiting) || wait_new;

    for (int i = 0; i < N_SLOTS; i++) begin
      occupied[i] = (control_nxt.slot[i] != SLOT_FREE);
    end

    // Older slot
    if (&opened) begin
      control_nxt.older = waiting_slot;
    end else if (opened[0]) begin
      control_nxt.older = occupied[1] ? 1'b1 : 1'b0;
    end else if (opened[1]) begin
      control_nxt.older = occupied[0] ? 1'b0 : 1'b1;
    end

    // Crossings spent filling
    //
    // The waiting group's slot starts one crossing ahead when both slots open
    // together, so that the one packer takes the two in successive crossings,
    // each at its own timeout.
    for (int i = 0; i < N_SLOTS; i++) begin
      if ((&opened) && (waiting_slot == 1'(i))) begin
        control_nxt.timer[i] = timer_t'(1);
      end else if (opened[i] || (control_nxt.slot[i] != SLOT_FILLING)) begin
        control_nxt.timer[i] = '0;
      end else begin
        control_nxt.timer[i] = control.timer[i] + timer_t'(1);
      end
    end

    // Illegal slot state
    for (int i = 0; i < N_SLOTS; i++) begin
      if (!(control.slot[i] inside {SLOT_FREE, SLOT_FILLING, SLOT_READY})) begin
        control_nxt.slot[i] = SLOT_FREE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_SLOTS; i++) begin
      if (take_waiting && (waiting_slot == 1'(i))) begin
        slot_crossing_r[i] <= waiting_crossing_r;
        slot_hitmap_r[i]   <= waiting_hitmap_r;
      end else if (open_new && (new_slot == 1'(i))) begin
        slot_crossing_r[i] <= sample_crossing_r;
        slot_hitmap_r[i]   <= hit;
      end

      if (complete && (complete_slot == 1'(i))) begin
        slot_hitmap_r[i]   <= complete_hitmap;
        slot_hit_data_r[i] <= packed_hit_data;
      end
    end

    if (wait_new) begin
      waiting_crossing_r <= sample_crossing_r;
      waiting_hitmap_r   <= hit;
    end
  end

  // ---------------------------------------------------------------------------
  // Losses
  // ---------------------------------------------------------------------------

  // A pixel can be an orphan and see a rising edge in the same crossing, which
  // loses two hits
  assign o_lost_hits = (HITS_W + 1)'(hit_count(
      lost | (lose_new ? hit : '0)
  )) + (HITS_W + 1)'(hit_count(
      orphan
  ));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // The column asserts the super-pixel and pixel properties of all of its
  // stations at once (oq_station_checks)

endmodule
