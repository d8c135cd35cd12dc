// =============================================================================
// oq_label_queue.sv : crossing time to label and epoch conversion
// =============================================================================

module oq_label_queue
  import oq_pkg::*;
(
  input  logic      i_clk,
  input  logic      i_rst_n,
  input  logic      i_xing_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  // Event number and trigger belong to the trigger matcher
  input  oq_xing_t  i_xing,
  /* verilator lint_on UNUSEDSIGNAL */
  input  oq_time_t  i_lookup_time,
  output oq_label_t o_lookup_label,
  output oq_time_t  o_lookup_crossing,
  output oq_epoch_t o_lookup_epoch,
  output logic      o_known,
  input  logic      i_release,
  input  oq_time_t  i_release_time,
  input  logic      i_release_restart,
  output oq_label_t o_release_label,
  output oq_time_t  o_release_crossing,
  output oq_epoch_t o_release_epoch,
  output logic      o_mismatch
);

  localparam int DEPTH   = BCR_QUEUE_DEPTH;
  localparam int INDEX_W = $clog2(DEPTH);
  localparam int PTR_W   = INDEX_W + 1;
  localparam int HALF    = 1 << (TIME_W - 1);

  typedef struct packed {
    oq_time_t  crossing;
    oq_label_t label;
    oq_epoch_t epoch;
    logic      restart;
  } boundary_t;

  typedef struct packed {
    logic      known;
    oq_time_t  crossing;
    oq_label_t label;
    oq_epoch_t epoch;
  } tail_t;

  // ---------------------------------------------------------------------------
  // Triplicated pointers and crossing-side state
  // ---------------------------------------------------------------------------

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] write_ptr_nxt;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] read_ptr_nxt;
  tail_t            tail;
  tail_t            tail_nxt;
  logic [2:0]       mismatch;

  oq_tmr_reg #(
    .WIDTH       (PTR_W),
    .RESET_VALUE ('0),
    .SELF_CORRECT(1'b1)
  ) u_write_ptr (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (1'b1),
    .i_d       (write_ptr_nxt),
    .o_q       (write_ptr),
    .o_mismatch(mismatch[0])
  );

  oq_tmr_reg #(
    .WIDTH       (PTR_W),
    .RESET_VALUE ('0),
    .SELF_CORRECT(1'b1)
  ) u_read_ptr (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (1'b1),
    .i_d       (read_ptr_nxt),
    .o_q       (read_ptr),
    .o_mismatch(mismatch[1])
  );

  oq_tmr_reg #(
    .WIDTH       ($bits(tail_t)),
    .RESET_VALUE ('0),
    .SELF_CORRECT(1'b1)
  ) u_tail (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (1'b1),
    .i_d       (tail_nxt),
    .o_q       (tail),
    .o_mismatch(mismatch[2])
  );

  assign o_mismatch = |mismatch;

  // ---------------------------------------------------------------------------
  // Boundaries from the crossing records
  // ---------------------------------------------------------------------------

  boundary_t        entry_r[DEPTH];
  boundary_t        base_r;
  logic             base_known_r;
  boundary_t        previous_r;
  logic             previous_known_r;
  logic [PTR_W-1:0] used;
  logic             full;
  logic             step;
  logic             jump;
  logic             push;
  oq_epoch_t        next_epoch;

  assign used       = write_ptr - read_ptr;
  assign full       = (used == PTR_W'(DEPTH));
  assign step       = i_xing.bcr || i_xing.ecr || i_xing.restart;
  assign jump       = (i_xing.label != oq_label_t'(tail.label + 1'b1))
                   || (i_xing.crossing != oq_time_t'(tail.crossing + 1'b1));
  assign next_epoch = oq_epoch_t'(tail.epoch + EPOCH_W'(step));
  assign push       = i_xing_valid && tail.known && (step || jump) && !full;

  always_comb begin
    tail_nxt      = tail;
    write_ptr_nxt = write_ptr + PTR_W'(push);
    if (i_xing_valid) begin
      tail_nxt.known    = 1'b1;
      tail_nxt.crossing = i_xing.crossing;
      tail_nxt.label    = i_xing.label;
      tail_nxt.epoch    = tail.known ? next_epoch : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[write_ptr[INDEX_W-1:0]] <= '{
          crossing: i_xing.crossing,
          label: i_xing.label,
          epoch: next_epoch,
          restart: i_xing.restart
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Boundary selection
  // ---------------------------------------------------------------------------

  // A time passes an entry when it is at or after the entry's crossing. Only
  // entries ahead of the first restart count, because times on either side of
  // a restart cannot be compared.
  boundary_t          ordered[DEPTH];
  logic [DEPTH-1:0]   present;
  logic [DEPTH-1:0]   usable;
  logic [DEPTH-1:0]   lookup_passed;
  logic [DEPTH-1:0]   release_passed;
  logic [DEPTH-1:0]   restart_at;
  logic [DEPTH-1:0]   clear_before;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      ordered[k]        = entry_r[INDEX_W'(read_ptr[INDEX_W-1:0] + INDEX_W'(k))];
      present[k]        = (PTR_W'(k) < used);
      restart_at[k]     = present[k] && ordered[k].restart;
      lookup_passed[k]  = int'(age_of(i_lookup_time, ordered[k].crossing)) < HALF;
      release_passed[k] = int'(age_of(i_release_time, ordered[k].crossing)) < HALF;
    end
  end

  always_comb begin
    logic clear;
    clear = 1'b1;
    for (int k = 0; k < DEPTH; k++) begin
      clear     = clear && present[k] && !restart_at[k];
      usable[k] = clear;
    end
  end

  assign clear_before = {usable[DEPTH-2:0], 1'b1};

  // The chosen boundary leaves as it is, and the caller adds the crossing's
  // distance from it in its next stage to keep the compare and the add apart.
  /* verilator lint_off UNUSEDSIGNAL */
  // A record lookup has no use for the restart mark
  boundary_t        lookup_base;
  /* verilator lint_on UNUSEDSIGNAL */
  boundary_t        release_base;
  logic [PTR_W-1:0] release_pops;

  // A late or gap record can be older than the base, and the boundary before
  // it then still gives the right label
  logic base_passed;
  logic previous_passed;

  assign base_passed     = int'(age_of(i_lookup_time, base_r.crossing)) < HALF;
  assign previous_passed = int'(age_of(i_lookup_time, previous_r.crossing)) < HALF;

  always_comb begin
    lookup_base  = (!base_passed && previous_known_r && previous_passed) ? previous_r : base_r;
    release_base = base_r;
    release_pops = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (usable[k] && lookup_passed[k]) begin
        lookup_base = ordered[k];
      end
      if (usable[k] && release_passed[k]) begin
        release_base = ordered[k];
        release_pops = PTR_W'(k + 1);
      end
    end
    // a restart release moves the base to the first restart boundary
    if (i_release_restart) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (restart_at[k] && clear_before[k]) begin
          release_base = ordered[k];
          release_pops = PTR_W'(k + 1);
        end
      end
    end
  end

  assign o_lookup_label     = lookup_base.label;
  assign o_lookup_crossing  = lookup_base.crossing;
  assign o_lookup_epoch     = lookup_base.epoch;
  assign o_release_label    = release_base.label;
  assign o_release_crossing = release_base.crossing;
  assign o_release_epoch    = release_base.epoch;
  assign o_known            = base_known_r;

  assign read_ptr_nxt    = read_ptr + (i_release ? release_pops : '0);

  // ---------------------------------------------------------------------------
  // Base boundary
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r           <= '0;
      base_known_r     <= 1'b0;
      previous_r       <= '0;
      previous_known_r <= 1'b0;
    end else if (i_xing_valid && !tail.known) begin
      base_r       <= '{crossing: i_xing.crossing, label: i_xing.label, epoch: '0, restart: 1'b0};
      base_known_r <= 1'b1;
    end else if (i_release && release_pops != '0) begin
      base_r           <= release_base;
      previous_r       <= base_r;
      previous_known_r <= !release_base.restart;
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_xing_valid && tail.known && (step || jump) |-> !full)
  else $error("oq_label_queue: more than %0d boundaries pending", DEPTH);

  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= PTR_W'(DEPTH))
  else $error("oq_label_queue: pointer difference %0d", used);

  a_known_on_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> base_known_r)
  else $error("oq_label_queue: release before any crossing record");
`endif

endmodule
