// =============================================================================
// oq_sorter_pool.sv : free address pool of one store bank
// =============================================================================

module oq_sorter_pool #(
    parameter  int BANK_DEPTH   = 2048,
    parameter  int READ_LATENCY = 2,
    localparam int INDEX_W      = $clog2(BANK_DEPTH)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_ram_rst_n,
    input  logic               i_flush,
    output logic               o_available,
    output logic [INDEX_W-1:0] o_index,
    input  logic               i_pop,
    input  logic               i_push,
    input  logic [INDEX_W-1:0] i_push_index,
    output logic               o_corrected,
    output logic               o_uncorrectable,
    output logic               o_mismatch
);

  localparam int WORD_INDICES = 4;
  localparam int OUT_INDICES = 2 * WORD_INDICES;
  localparam int POOL_WORDS = BANK_DEPTH / WORD_INDICES;
  localparam int POINTER_W = (POOL_WORDS > 1) ? $clog2(POOL_WORDS) : 1;
  localparam int WORD_W = WORD_INDICES * INDEX_W;
  localparam int CODE_W = oq_pkg::secded_code_w(WORD_W);

  typedef logic [INDEX_W-1:0] index_t;

  // ---------------------------------------------------------------------------
  // Control state, triplicated
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [INDEX_W:0]        fresh;
    logic [POINTER_W-1:0]    write_pointer;
    logic [POINTER_W-1:0]    read_pointer;
    logic [POINTER_W:0]      words;
    logic [2:0]              in_count;
    logic                    spill_pending;
    logic [OUT_INDICES-1:0]  out_valid;
    logic                    fill_half;
    logic [READ_LATENCY-1:0] fill_busy;
  } state_t;

  state_t state_r;
  state_t state_nxt;

  oq_tmr_reg #(
      .WIDTH       ($bits(state_t)),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (state_nxt),
      .o_value   (state_r),
      .o_mismatch(o_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Staging words
  // ---------------------------------------------------------------------------

  index_t       in_word_r   [WORD_INDICES];
  index_t       in_word_nxt [WORD_INDICES];
  index_t       out_word_r  [ OUT_INDICES];
  index_t       spill_word_r[WORD_INDICES];

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------

  logic         fresh_left;
  logic         out_any;
  logic         in_direct;
  logic   [2:0] out_first;

  assign fresh_left = state_r.fresh < (INDEX_W + 1)'(BANK_DEPTH);
  assign out_any = state_r.out_valid != '0;

  // Freed indices are handed out of the push staging only while the RAM holds
  // no word, so that the staging never competes with a fill
  assign in_direct  = (state_r.in_count != 3'd0) && (state_r.words == '0)
                   && !state_r.spill_pending && (state_r.fill_busy == '0);

  always_comb begin
    out_first = '0;
    for (int i = OUT_INDICES - 1; i >= 0; i--) begin
      if (state_r.out_valid[i]) begin
        out_first = 3'(i);
      end
    end
  end

  assign o_available = fresh_left || out_any || in_direct;

  always_comb begin
    if (fresh_left) begin
      o_index = state_r.fresh[INDEX_W-1:0];
    end else if (out_any) begin
      o_index = out_word_r[out_first];
    end else begin
      o_index = in_word_r[state_r.in_count[1:0]-2'd1];
    end
  end

  logic pop_fresh;
  logic pop_out;
  logic pop_in;

  assign pop_fresh = i_pop && fresh_left;
  assign pop_out   = i_pop && !fresh_left && out_any;
  assign pop_in    = i_pop && !fresh_left && !out_any;

  // ---------------------------------------------------------------------------
  // Pool RAM port
  // ---------------------------------------------------------------------------

  logic                 ram_enable;
  logic                 ram_write;
  logic [POINTER_W-1:0] ram_address;
  logic [   WORD_W-1:0] spill_data;
  logic [   CODE_W-1:0] spill_code;
  logic [   CODE_W-1:0] fill_code;
  logic [   WORD_W-1:0] fill_data;
  logic                 fill_issue;
  logic                 fill_low_empty;
  logic                 fill_high_empty;
  logic                 fill_return;
  logic                 fill_single;
  logic                 fill_double;

  // Two staging words, refilled one at a time, cover the RAM read latency
  assign fill_low_empty = state_r.out_valid[WORD_INDICES-1:0] == '0;
  assign fill_high_empty = state_r.out_valid[OUT_INDICES-1:WORD_INDICES] == '0;
  assign fill_issue      = !state_r.spill_pending && (fill_low_empty || fill_high_empty)
                        && (state_r.fill_busy == '0) && (state_r.words != '0);
  assign fill_return = state_r.fill_busy[READ_LATENCY-1];
  assign ram_enable = state_r.spill_pending || fill_issue;
  assign ram_write = state_r.spill_pending;
  assign ram_address = state_r.spill_pending ? state_r.write_pointer : state_r.read_pointer;

  always_comb begin
    for (int i = 0; i < WORD_INDICES; i++) begin
      spill_data[i*INDEX_W+:INDEX_W] = spill_word_r[i];
    end
  end

  oq_secded_enc #(
      .DATA_W(WORD_W)
  ) u_encode (
      .i_data(spill_data),
      .o_code(spill_code)
  );

  oq_ram_sp #(
      .WIDTH       (CODE_W),
      .DEPTH       (POOL_WORDS),
      .READ_LATENCY(READ_LATENCY)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_ram_rst_n),
      .i_en   (ram_enable),
      .i_we   (ram_write),
      .i_addr (ram_address),
      .i_wdata(spill_code),
      .o_rdata(fill_code)
  );

  oq_secded_dec #(
      .DATA_W(WORD_W)
  ) u_decode (
      .i_code  (fill_code),
      .o_data  (fill_data),
      .o_single(fill_single),
      .o_double(fill_double)
  );

  assign o_corrected     = fill_return && fill_single;
  assign o_uncorrectable = fill_return && fill_double;

  // ---------------------------------------------------------------------------
  // Push staging
  // ---------------------------------------------------------------------------

  logic spill;

  assign spill = i_push && !pop_in && (state_r.in_count == 3'd4);

  // The pop comes late from the sorter's bank choice, so both outcomes of a
  // push are formed from registers first and the pop only selects between
  // them. A spill refills slot 0, which is slot in_count[1:0] at a count of 4.
  index_t in_word_popped[WORD_INDICES];
  index_t in_word_pushed[WORD_INDICES];

  always_comb begin
    in_word_popped = in_word_r;
    in_word_pushed = in_word_r;
    in_word_popped[state_r.in_count[1:0]-2'd1] = i_push_index;
    in_word_pushed[state_r.in_count[1:0]] = i_push_index;

    if (!i_push) begin
      in_word_nxt = in_word_r;
    end else if (pop_in) begin
      in_word_nxt = in_word_popped;
    end else begin
      in_word_nxt = in_word_pushed;
    end
  end

  always_ff @(posedge i_clk) begin
    in_word_r <= in_word_nxt;
    if (spill) begin
      spill_word_r <= in_word_r;
    end
    if (fill_return) begin
      for (int i = 0; i < WORD_INDICES; i++) begin
        out_word_r[(state_r.fill_half?WORD_INDICES : 0)+i] <= fill_data[i*INDEX_W+:INDEX_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  function automatic logic [POINTER_W-1:0] step(logic [POINTER_W-1:0] pointer);
    return (int'(pointer) == POOL_WORDS - 1) ? '0 : pointer + POINTER_W'(1);
  endfunction

  always_comb begin
    state_nxt = state_r;

    if (pop_fresh) begin
      state_nxt.fresh = state_r.fresh + (INDEX_W + 1)'(1);
    end
    if (pop_out) begin
      state_nxt.out_valid[out_first] = 1'b0;
    end

    if (spill) begin
      state_nxt.in_count      = 3'd1;
      state_nxt.spill_pending = 1'b1;
    end else if (i_push && !pop_in) begin
      state_nxt.in_count = state_r.in_count + 3'd1;
    end else if (pop_in && !i_push) begin
      state_nxt.in_count = state_r.in_count - 3'd1;
    end

    if (state_r.spill_pending) begin
      state_nxt.write_pointer = step(state_r.write_pointer);
      state_nxt.words         = state_r.words + (POINTER_W + 1)'(1);
      if (!spill) begin
        state_nxt.spill_pending = 1'b0;
      end
    end else if (fill_issue) begin
      state_nxt.read_pointer = step(state_r.read_pointer);
      state_nxt.words        = state_r.words - (POINTER_W + 1)'(1);
    end

    state_nxt.fill_busy = {state_r.fill_busy[READ_LATENCY-2:0], fill_issue};
    if (fill_issue) begin
      state_nxt.fill_half = !fill_low_empty;
    end
    if (fill_return) begin
      if (state_r.fill_half) begin
        state_nxt.out_valid[OUT_INDICES-1:WORD_INDICES] = '1;
      end else begin
        state_nxt.out_valid[WORD_INDICES-1:0] = '1;
      end
    end

    if (i_flush) begin
      state_nxt = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  int free_count;

  always_comb begin
    free_count = BANK_DEPTH - int'(state_r.fresh) + WORD_INDICES * int'(state_r.words)
               + int'(state_r.in_count) + $countones(state_r.out_valid) +
        (state_r.spill_pending ? WORD_INDICES : 0) + (state_r.fill_busy != '0 ? WORD_INDICES : 0);
  end

  initial begin
    assert (READ_LATENCY == 2 && BANK_DEPTH >= WORD_INDICES)
    else $fatal(1, "oq_sorter_pool: needs READ_LATENCY 2 and at least four entries");
  end

  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  a_pop_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_pop |-> o_available)
  else $error("oq_sorter_pool: pop from an empty pool");

  a_no_double_spill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    spill |-> !state_r.spill_pending)
  else $error("oq_sorter_pool: push staging overflow");

  a_free_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    free_count <= BANK_DEPTH)
  else $error("oq_sorter_pool: %0d free indices in a bank of %0d", free_count, BANK_DEPTH);

  a_words_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    int'(state_r.words) <= POOL_WORDS)
  else $error("oq_sorter_pool: pool RAM overflow");
`endif

endmodule
