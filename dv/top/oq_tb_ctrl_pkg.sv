// =============================================================================
// oq_tb_ctrl_pkg.sv : fast-command stream driver and decoder model
// =============================================================================

`timescale 1ns / 1ps

package oq_tb_ctrl_pkg;

  // ===========================================================================
  // Command code
  // ===========================================================================

  localparam logic [3:0] FC_IDLE    = 4'h0;
  localparam logic [3:0] FC_SYNC    = 4'h1;
  localparam logic [3:0] FC_TRIGGER = 4'h2;
  localparam logic [3:0] FC_BCR     = 4'h4;
  localparam logic [3:0] FC_ECR     = 4'h6;
  localparam logic [3:0] FC_CAL     = 4'h9;

  localparam int FC_NONE = -1;

  // First crossing after a bx reset alone at which the decoder can count
  // itself locked, with the periphery running. The bx reset leaves the
  // crossing FIFO open, so no lock waits for it.
  localparam int FC_PATH_OPEN = 0;

  typedef enum int {
    FC_EXACT,
    FC_CORRECTED,
    FC_UNCORRECTABLE
  } fc_check_e;

  function automatic logic [7:0] fc_encode(input logic [3:0] value);
    logic [7:0] code;
    code[3] = value[0];
    code[5] = value[1];
    code[6] = value[2];
    code[7] = value[3];
    code[1] = value[0] ^ value[1] ^ value[3];
    code[2] = value[0] ^ value[2] ^ value[3];
    code[4] = value[1] ^ value[2] ^ value[3];
    code[0] = ^code[7:1];
    return code;
  endfunction

  // Syndrome is the position of a single flipped bit among bits 1 to 7, and
  // the overall parity tells a single flip from a double one.
  function automatic fc_check_e fc_decode(input logic [7:0] code, output logic [3:0] value);
    logic [2:0] syndrome;
    logic       parity;
    logic [7:0] fixed;
    syndrome = '0;
    for (int i = 1; i < 8; i++) begin
      if (code[i]) syndrome ^= 3'(i);
    end
    parity = ^code;
    fixed  = code;
    if (parity) fixed[syndrome] = ~fixed[syndrome];
    value = {fixed[7], fixed[6], fixed[5], fixed[3]};
    if (!parity && syndrome == 0) return FC_EXACT;
    if (parity) return FC_CORRECTED;
    return FC_UNCORRECTABLE;
  endfunction

  function automatic bit fc_is_command(input logic [3:0] value);
    return value inside {FC_TRIGGER, FC_BCR, FC_ECR, FC_CAL};
  endfunction

  function automatic string fc_name(input int value);
    case (value)
      int'(FC_IDLE):    return "IDLE";
      int'(FC_SYNC):    return "SYNC";
      int'(FC_TRIGGER): return "TRIGGER";
      int'(FC_BCR):     return "BCR";
      int'(FC_ECR):     return "ECR";
      int'(FC_CAL):     return "CAL";
      FC_NONE:          return "none";
      default:          return $sformatf("value 0x%0h", value);
    endcase
  endfunction

  // ===========================================================================
  // Stream driver
  // ===========================================================================

  // Symbols are queued as bits and taken eight at a time by next_word(), once
  // per bx cycle. IDLE fills the stream whenever nothing is queued, so the
  // alignment only moves through set_offset().
  class oq_fastcmd_driver;
    int      offset;
    longint  words_sent;
    longint  symbols_sent;
    bit      stream[$];

    function new(int start_offset = 0);
      offset       = 0;
      words_sent   = 0;
      symbols_sent = 0;
      set_offset(start_offset);
    endfunction

    function void send_code(logic [7:0] code);
      for (int i = 0; i < 8; i++) stream.push_back(code[i]);
      symbols_sent++;
    endfunction

    // A flip mask of one bit gives a correctable symbol, two bits an
    // uncorrectable one.
    function void send(logic [3:0] value, logic [7:0] flip = 8'h00);
      send_code(fc_encode(value) ^ flip);
    endfunction

    function void send_idle(int count = 1);
      repeat (count) send(FC_IDLE);
    endfunction

    function void send_sync(int count);
      repeat (count) send(FC_SYNC);
    endfunction

    // Zero bits pad the stream to the new alignment. They read as IDLE at the
    // new offset and as damaged symbols at the old one.
    function void set_offset(int new_offset);
      int shift;
      shift = (new_offset - offset + 8) % 8;
      repeat (shift) stream.push_back(1'b0);
      offset = new_offset % 8;
    endfunction

    function int queued_bits();
      return stream.size();
    endfunction

    // Bx cycles until every queued symbol has been put on the port.
    function int cycles_to_drain();
      return (stream.size() + 7) / 8;
    endfunction

    function logic [7:0] next_word();
      logic [7:0] word;
      if (stream.size() < 8) send(FC_IDLE);
      for (int i = 0; i < 8; i++) word[i] = stream.pop_front();
      words_sent++;
      return word;
    endfunction
  endclass

  // ===========================================================================
  // Decoder model
  // ===========================================================================

  // Reference decoder fed with every word sampled while the bx domain is out
  // of reset. Where the lock rule leaves a choice, the model keeps both
  // readings: lock_early and lock_late bound the crossing of the last SYNC of
  // a lock, and dropped_min and dropped_max bound the DROPPED count. A lock
  // found before FC_PATH_OPEN takes effect there, and its marks move to the
  // crossing before it, as if its last SYNC had come then. The model holds
  // for bx resets with the periphery out of reset, as the tests use them.
  class oq_fastcmd_model;
    int      lock_count;
    int      unlock_count;
    int      crossing;
    logic [7:0] previous_word;
    bit      locked;
    int      candidate;
    int      sync_run;
    int      bad_run;
    longint  corrected;
    longint  dropped_min;
    longint  dropped_max;
    int      lock_early;
    int      lock_late;
    bit      lock_waited;
    int      unlock_crossing;
    int      acted;
    int      acted_check;
    int      move_run;

    function new();
      lock_count   = 4;
      unlock_count = 4;
      reset();
    endfunction

    // The bx reset also returns the count registers to their defaults.
    function void reset();
      crossing        = 0;
      previous_word   = 8'h00;
      locked          = 0;
      candidate       = 0;
      sync_run        = 0;
      move_run        = 0;
      bad_run         = 0;
      corrected       = 0;
      dropped_min     = 0;
      dropped_max     = 0;
      lock_early      = -1;
      lock_late       = -1;
      lock_waited     = 0;
      unlock_crossing = -1;
      acted           = FC_NONE;
      acted_check     = FC_EXACT;
      lock_count      = 4;
      unlock_count    = 4;
    endfunction

    function logic [7:0] symbol_at(logic [15:0] window, int k);
      return window[k+:8];
    endfunction

    // One word per crossing; returns the command that acts at this crossing
    // or FC_NONE.
    function int sample(logic [7:0] word);
      logic [15:0] window;
      logic [3:0]  value;
      fc_check_e   check;
      bit          acting;
      int          first_sync;
      int          needed_lock;
      int          needed_unlock;

      window      = {word, previous_word};
      acted       = FC_NONE;
      acted_check = FC_EXACT;
      needed_lock   = (lock_count == 0) ? 1 : lock_count;
      needed_unlock = (unlock_count == 0) ? 1 : unlock_count;
      acting        = locked && crossing >= FC_PATH_OPEN;

      if (locked && crossing == FC_PATH_OPEN && lock_late >= 0 && lock_late < crossing - 1) begin
        lock_early  = crossing - 1;
        lock_late   = crossing - 1;
        lock_waited = 1;
      end

      // Before the FIFO opens, a locked decoder counts commands as dropped
      if (locked) begin
        check = fc_decode(symbol_at(window, candidate), value);
        case (check)
          FC_EXACT, FC_CORRECTED: begin
            bad_run = 0;
            if (acting && check == FC_CORRECTED) corrected++;
            if (fc_is_command(value) && acting) begin
              acted       = int'(value);
              acted_check = check;
            end else if (fc_is_command(value)) begin
              dropped_min++;
              dropped_max++;
            end
          end
          default: begin
            if (acting) begin
              dropped_min++;
              dropped_max++;
            end
            bad_run++;
            if (bad_run >= needed_unlock) begin
              locked          = 0;
              sync_run        = 0;
              move_run        = 0;
              unlock_crossing = crossing;
            end
          end
        endcase
      end else begin
        // Lowest offset with an exact SYNC
        first_sync = -1;
        for (int k = 7; k >= 0; k--) begin
          if (symbol_at(window, k) == fc_encode(FC_SYNC)) first_sync = k;
        end

        // Commands seen while unlocked
        check = fc_decode(symbol_at(window, candidate), value);
        if (check != FC_UNCORRECTABLE && fc_is_command(value)) begin
          if (first_sync < 0 || symbol_at(window, candidate) == fc_encode(FC_SYNC)) begin
            dropped_min++;
            dropped_max++;
          end else begin
            dropped_max++;
          end
        end
        if (first_sync >= 0 && symbol_at(window, candidate) != fc_encode(FC_SYNC)) begin
          check = fc_decode(symbol_at(window, first_sync), value);
          if (check != FC_UNCORRECTABLE && fc_is_command(value)) dropped_max++;
        end

        // Candidate and lock run
        if (first_sync < 0) begin
          sync_run = 0;
          move_run = 0;
        end else if (symbol_at(window, candidate) == fc_encode(FC_SYNC)) begin
          sync_run++;
          if (move_run > 0) move_run++;
        end else begin
          candidate = first_sync;
          sync_run  = 0;
          move_run  = 1;
        end

        // A run that started with a move of the candidate reaches the lock
        // one crossing early if the move counts as the first SYNC.
        if (move_run >= needed_lock && lock_early < 0) lock_early = crossing;
        if (sync_run >= needed_lock) begin
          if (lock_early < 0) lock_early = crossing;
          lock_late = crossing;
          locked    = 1;
          bad_run   = 0;
          sync_run  = 0;
          move_run  = 0;
        end
      end

      // No wrap at 2^14, because the lock marks are compared with the
      // harness crossing count, which keeps counting
      previous_word = word;
      crossing      = crossing + 1;
      return acted;
    endfunction

    // Clear the lock bounds before the next lock is looked for.
    function void clear_lock_marks();
      lock_early      = -1;
      lock_late       = -1;
      lock_waited     = 0;
      unlock_crossing = -1;
    endfunction
  endclass

endpackage
