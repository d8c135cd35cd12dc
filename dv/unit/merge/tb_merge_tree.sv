// =============================================================================
// tb_merge_tree.sv : stimulus and checks for one merge tree
// =============================================================================

module tb_merge_tree
  import oq_pkg::*;
#(
    parameter int N           = N_SP_COLS,
    parameter int UPSET_PHASE = 0
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int SEQ_W = 12;
  localparam int MAX_SEQ = 1 << SEQ_W;
  localparam int AGE_LIMIT = 128;
  localparam int LEVELS = (N <= 4) ? 1 : (N <= 16) ? 2 : (N <= 64) ? 3 : (N <= 256) ? 4 : 5;

  // Wait bound of an aged record, from the specification: 3 cycles per level
  // and one more, 2 per level plus one for every other aged record in the
  // tree while it waits, and every cycle in which the output takes nothing
  localparam int AGED_BASE = 3 * LEVELS + 1;
  localparam int AGED_EACH = 2 * LEVELS + 1;

  localparam int FAIR_START = 200;
  localparam int FAIR_END = FAIR_START + 40 * N;
  localparam int AGING_END = FAIR_END + 80 * N;
  localparam int BUSY_END = AGING_END + 60 * N;

  logic                         clk;
  logic                         rst_n;
  oq_time_t                     now;
  logic       [AGE_LIMIT_W-1:0] age_limit;
  logic                         in_valid   [N];
  oq_record_t                   in_record  [N];
  logic                         in_ready   [N];
  logic                         out_valid;
  oq_record_t                   out_record;
  logic                         out_ready;
  logic                         upset;

  assign clk = i_clk;

  oq_merge #(
      .N_INPUTS(N)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_now      (now),
      .i_age_limit(age_limit),
      .i_valid    (in_valid),
      .i_record   (in_record),
      .o_ready    (in_ready),
      .o_valid    (out_valid),
      .o_record   (out_record),
      .i_ready    (out_ready),
      .o_upset    (upset)
  );

  // ---------------------------------------------------------------------------
  // Twin without upsets
  // ---------------------------------------------------------------------------

  logic       twin_ready [N];
  logic       twin_valid;
  oq_record_t twin_record;
  logic       twin_upset;

  oq_merge #(
      .N_INPUTS(N)
  ) twin (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_now      (now),
      .i_age_limit(age_limit),
      .i_valid    (in_valid),
      .i_record   (in_record),
      .o_ready    (twin_ready),
      .o_valid    (twin_valid),
      .o_record   (twin_record),
      .i_ready    (out_ready),
      .o_upset    (twin_upset)
  );

  // Upsets go into copies of dut only, so every output must match the twin
  string tree_path;

  initial tree_path = $sformatf("%m");

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid !== twin_valid || (twin_valid && out_record !== twin_record)) begin
        $error("tb_merge: %0d inputs, output differs from the twin at cycle %0d", N, cycle);
        errors++;
      end
      for (int i = 0; i < N; i++) begin
        if (in_ready[i] !== twin_ready[i]) begin
          $error("tb_merge: %0d inputs, ready of input %0d differs from the twin at cycle %0d", N, i, cycle);
          errors++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------

  int sent             [N];
  int received         [N];
  int fair_count       [N];
  int presented        [N];
  bit seen             [N] [MAX_SEQ];
  int cycle;
  int errors;
  int aged_sent;
  int aged_received;
  int aged_latency_max;
  int aged_others_max;
  int aged_margin_min;
  int aged_out_before[int];
  int held_before    [int];
  int held_cycles;

  // One bit of one copy of a random node register at a time, under traffic.
  // Trees of one testbench flip on cycles of their own phase, because the
  // probes serve one request per time step.
  oq_upset_check u_upsets (
      .i_clk       (clk),
      .i_check     (rst_n),
      .i_on        (1'b1),
      .i_upset     (upset),
      .i_twin_upset(twin_upset),
      .i_running   (cycle < BUSY_END - 400),
      .i_allowed   (1'b1),
      .i_phase     ((cycle % 2) == UPSET_PHASE)
  );

  // The low bits of the hit data carry the sequence number, the input and
  // two flags, and the bits above them are random, so that the whole record
  // can be compared with the one sent
  localparam int AGED_PACKET_BIT = SEQ_W + 8;
  localparam int AGED_BIT = SEQ_W + 9;

  typedef logic [HIT_DATA_W-1:0] hit_bits_t;

  oq_record_t sent_record[int];

  function automatic oq_record_t make_record(int source, int seq, bit aged, bit gap);
    oq_record_t rec;
    hit_bits_t  bits;
    for (int i = 0; i < HIT_DATA_W; i += 32) begin
      bits[i+:32] = $urandom;
    end
    bits[SEQ_W-1:0]       = SEQ_W'(seq);
    bits[SEQ_W+:8]        = 8'(source);
    bits[AGED_PACKET_BIT] = aged && !gap;
    bits[AGED_BIT]        = aged;
    rec          = '0;
    rec.kind     = gap ? REC_GAP : REC_PACKET;
    rec.column   = COL_W'(source);
    rec.station  = STATION_W'(seq);
    rec.crossing = aged ? oq_time_t'(now - oq_time_t'(AGE_LIMIT) - 14'd3) : now;
    rec.hit_data = oq_hit_data_t'(bits);
    return rec;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      int        source;
      int        seq;
      hit_bits_t bits;
      bits   = hit_bits_t'(out_record.hit_data);
      source = int'(bits[SEQ_W+:8]);
      seq    = int'(bits[SEQ_W-1:0]);
      if (source >= N) begin
        $error("tb_merge: %0d inputs, record from unknown input %0d", N, source);
        errors++;
      end else if (seen[source][seq]) begin
        $error("tb_merge: %0d inputs, record %0d of input %0d delivered twice", N, seq, source);
        errors++;
      end else begin
        seen[source][seq] = 1'b1;
        if (out_record !== sent_record[source*MAX_SEQ+seq]) begin
          $error("tb_merge: %0d inputs, record %0d of input %0d changed on its way", N, seq,
                 source);
          errors++;
        end
        sent_record.delete(source * MAX_SEQ + seq);
        if (seq != received[source]) begin
          $error("tb_merge: %0d inputs, input %0d gave record %0d, expected %0d", N, source, seq,
                 received[source]);
          errors++;
        end
        received[source]++;
        if (cycle >= FAIR_START && cycle < FAIR_END) begin
          fair_count[source]++;
        end
        if (bits[AGED_BIT]) begin
          int key;
          int others;
          int latency;
          int bound;
          // Other aged records in the tree at some time during the wait:
          // all sent before this one leaves, less those out before it came
          key     = source * MAX_SEQ + seq;
          latency = cycle - presented[source];
          others  = aged_sent - 1 - aged_out_before[key];
          bound   = AGED_BASE + others * AGED_EACH + held_cycles - held_before[key];
          aged_received++;
          if (latency > aged_latency_max) begin
            aged_latency_max = latency;
          end
          if (others > aged_others_max) begin
            aged_others_max = others;
          end
          if (bound - latency < aged_margin_min) begin
            aged_margin_min = bound - latency;
          end
          if (latency > bound) begin
            $error("tb_merge: %0d inputs, aged record of input %0d took %0d cycles, bound %0d with %0d others",
                   N, source, latency, bound, others);
            errors++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) begin
        in_valid[i] <= 1'b0;
      end
      out_ready <= 1'b0;
    end else begin
      if ((cycle % 10) == 9) begin
        now <= now + 14'd1;
      end
      out_ready <= (cycle >= AGING_END) ? ($urandom_range(0, 99) < 55) : 1'b1;

      for (int i = 0; i < N; i++) begin
        bit advance;
        advance = in_valid[i] && in_ready[i];
        if (advance) begin
          sent[i]++;
        end
        if (advance || !in_valid[i]) begin
          bit start;
          bit aged;
          start = (cycle < BUSY_END) && (sent[i] < MAX_SEQ)
               && ((cycle < AGING_END) || ($urandom_range(0, 3) != 0));
          aged = (cycle >= FAIR_END) && (cycle < AGING_END) && ($urandom_range(0, N - 1) == 0);
          if (start) begin
            oq_record_t rec;
            rec = make_record(i, sent[i], aged, aged && ($urandom_range(0, 1) == 0));
            sent_record[i*MAX_SEQ+sent[i]] = rec;
            in_valid[i]  <= 1'b1;
            in_record[i] <= rec;
            presented[i] <= cycle + 1;
            if (aged) begin
              aged_sent++;
              aged_out_before[i*MAX_SEQ+sent[i]] = aged_received;
              held_before[i*MAX_SEQ+sent[i]]     = held_cycles + int'(!out_ready);
            end
          end else begin
            in_valid[i] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence and checks
  // ---------------------------------------------------------------------------

  // Cycles in which the output takes nothing, which every wait bound adds
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !out_ready) begin
      held_cycles <= held_cycles + 1;
    end
  end

  initial begin
    int fair_min;
    int fair_max;
    int total_sent;
    int total_received;

    o_done           = 1'b0;
    o_errors         = 0;
    cycle            = 0;
    errors           = 0;
    aged_sent        = 0;
    aged_received    = 0;
    aged_latency_max = 0;
    held_cycles      = 0;
    aged_others_max  = 0;
    aged_margin_min  = AGED_BASE;
    now              = 14'd16300;
    age_limit        = AGE_LIMIT_W'(AGE_LIMIT);
    for (int i = 0; i < N; i++) begin
      sent[i]       = 0;
      received[i]   = 0;
      fair_count[i] = 0;
      in_record[i]  = '0;
    end
    u_upsets.start($sformatf("tb_merge: %0d inputs", N));
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      if (u_upsets.find({tree_path, ".dut."}, "merge") != 0) u_upsets.inject(50, 300);
    join_none

    wait (cycle == BUSY_END + 10 * N + 200);
    @(posedge clk);

    // Fairness with every input busy, which holds for a tree with short
    // branches only if each node weighs its inputs by the columns below them
    fair_min = fair_count[0];
    fair_max = fair_count[0];
    for (int i = 1; i < N; i++) begin
      fair_min = (fair_count[i] < fair_min) ? fair_count[i] : fair_min;
      fair_max = (fair_count[i] > fair_max) ? fair_count[i] : fair_max;
    end
    if (fair_max - fair_min > 2) begin
      $error("tb_merge: %0d inputs, unfair share, %0d to %0d records per input", N, fair_min,
             fair_max);
      errors++;
    end
    if (fair_min * N < (FAIR_END - FAIR_START) * 95 / 100) begin
      $error("tb_merge: %0d inputs, root below one record per cycle (%0d per input)", N,
             fair_min);
      errors++;
    end

    // Aging
    if (aged_sent < 20 || aged_received != aged_sent) begin
      $error("tb_merge: %0d inputs, %0d aged records sent, %0d received", N, aged_sent,
             aged_received);
      errors++;
    end

    // Every record once
    total_sent     = 0;
    total_received = 0;
    for (int i = 0; i < N; i++) begin
      total_sent += sent[i];
      total_received += received[i];
      if (sent[i] != received[i] || in_valid[i]) begin
        $error("tb_merge: %0d inputs, input %0d sent %0d, received %0d", N, i, sent[i],
               received[i]);
        errors++;
      end
    end
    if (total_sent == 0) begin
      $error("tb_merge: %0d inputs, no record sent", N);
      errors++;
    end

    $display("tb_merge: %0d inputs, %0d records, share %0d..%0d, %0d aged with latency up to %0d",
             N, total_received, fair_min, fair_max, aged_received, aged_latency_max);
    $display("tb_merge: %0d inputs, bound %0d + %0d per other aged record, up to %0d others, least margin %0d",
             N, AGED_BASE, AGED_EACH, aged_others_max, aged_margin_min);
    u_upsets.report(5);
    o_errors = errors + u_upsets.errors;
    o_done   = 1'b1;
  end

endmodule
