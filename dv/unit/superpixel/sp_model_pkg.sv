// =============================================================================
// sp_model_pkg.sv : cycle model of a super-pixel and its pixels
// =============================================================================

package sp_model_pkg;

  import oq_pkg::*;

  localparam int N_SLOTS = 2;

  typedef enum int {
    PIXEL_IDLE,
    PIXEL_COUNT,
    PIXEL_DONE
  } pixel_e;

  typedef enum int {
    SLOT_EMPTY,
    SLOT_OPEN,
    SLOT_SEALED
  } slot_e;

  class sp_model;

    // Configuration
    bit                           mask             [SP_PIXELS];
    bit                           tp_enable        [SP_PIXELS];

    // Pixels
    bit                           sample           [SP_PIXELS];
    bit                           previous         [SP_PIXELS];
    bit                           own_sample       [SP_PIXELS];
    pixel_e                       pixel            [SP_PIXELS];
    int                           tot              [SP_PIXELS];
    int                           fine             [SP_PIXELS];
    int                           sample_crossing;

    // Slots and waiting group
    slot_e                        slot             [  N_SLOTS];
    longint                       slot_age         [  N_SLOTS];
    int                           slot_crossing    [  N_SLOTS];
    bit           [ HITMAP_W-1:0] slot_hitmap      [  N_SLOTS];
    oq_hit_data_t                 slot_hit_data    [  N_SLOTS];
    bit                           waiting;
    longint                       waiting_age;
    int                           waiting_crossing;
    bit           [ HITMAP_W-1:0] waiting_hitmap;
    longint                       next_age;

    // Results of the current cycle
    bit           [SP_PIXELS-1:0] hits;
    bit           [SP_PIXELS-1:0] busy_rises;
    bit                           group_lost;

    // Event counts for the testbench
    int                           count_hits;
    int                           count_lost_busy;
    int                           count_lost_group;
    int                           count_waited;
    int                           count_saturated;
    int                           count_packets;
    int                           count_both_ready;

    function new();
      reset();
    endfunction

    function void reset();
      for (int p = 0; p < SP_PIXELS; p++) begin
        mask[p]       = 1'b0;
        tp_enable[p]  = 1'b0;
        sample[p]     = 1'b1;
        previous[p]   = 1'b1;
        own_sample[p] = 1'b0;
        pixel[p]      = PIXEL_IDLE;
        tot[p]        = 0;
        fine[p]       = 0;
      end
      for (int i = 0; i < N_SLOTS; i++) begin
        slot[i] = SLOT_EMPTY;
      end
      waiting         = 1'b0;
      next_age        = 0;
      sample_crossing = 0;
      evaluate();
    endfunction

    // -------------------------------------------------------------------------
    // Outputs of the current cycle
    // -------------------------------------------------------------------------

    function void evaluate();
      int free_slots;
      for (int p = 0; p < SP_PIXELS; p++) begin
        bit rising;
        rising        = sample[p] && !previous[p] && !mask[p];
        hits[p]       = rising && (pixel[p] == PIXEL_IDLE);
        busy_rises[p] = rising && (pixel[p] != PIXEL_IDLE);
      end

      // A new group is lost only if the waiting group stays where it is
      free_slots = 0;
      for (int i = 0; i < N_SLOTS; i++) begin
        if (slot[i] == SLOT_EMPTY) free_slots++;
      end
      group_lost = (hits != '0) && waiting && (free_slots == 0);
    endfunction

    function bit request();
      for (int i = 0; i < N_SLOTS; i++) begin
        if (slot[i] == SLOT_SEALED) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int oldest(slot_e kind);
      int chosen;
      chosen = -1;
      for (int i = 0; i < N_SLOTS; i++) begin
        if (slot[i] == kind && (chosen < 0 || slot_age[i] < slot_age[chosen])) chosen = i;
      end
      return chosen;
    endfunction

    function oq_bus_packet_t packet();
      oq_bus_packet_t pkt;
      int             chosen;
      pkt    = '0;
      chosen = oldest(SLOT_SEALED);
      if (chosen >= 0) begin
        pkt.crossing = oq_time_t'(slot_crossing[chosen]);
        pkt.hitmap   = slot_hitmap[chosen];
        pkt.hit_data = slot_hit_data[chosen];
      end
      return pkt;
    endfunction

    function int lost_hits();
      int total;
      total = 0;
      for (int p = 0; p < SP_PIXELS; p++) begin
        if (busy_rises[p]) total++;
        if (group_lost && hits[p]) total++;
      end
      return total;
    endfunction

    // -------------------------------------------------------------------------
    // Clock edge
    // -------------------------------------------------------------------------

    function void advance(bit grant, bit [SP_PIXELS-1:0] discriminator,
                          bit [SP_PIXELS-1:0][FINE_BITS-1:0] fine_time, bit test_pulse,
                          int crossing, bit cfg_we, bit [2*SP_PIXELS-1:0] cfg_data);
      slot_e slot_before [  N_SLOTS];
      bit    released    [SP_PIXELS];
      int    sealing;
      int    ready_count;

      for (int i = 0; i < N_SLOTS; i++) begin
        slot_before[i] = slot[i];
      end
      for (int p = 0; p < SP_PIXELS; p++) begin
        released[p] = 1'b0;
      end

      // Statistics
      count_hits += $countones(hits);
      count_lost_busy += $countones(busy_rises);
      if (group_lost) count_lost_group++;
      ready_count = 0;
      for (int i = 0; i < N_SLOTS; i++) begin
        if (slot[i] == SLOT_SEALED) ready_count++;
      end
      if (ready_count == N_SLOTS) count_both_ready++;

      // Send the oldest sealed slot
      if (grant && request()) begin
        slot[oldest(SLOT_SEALED)] = SLOT_EMPTY;
        count_packets++;
      end

      // Seal the oldest open slot whose pixels are all done
      sealing = -1;
      for (int i = 0; i < N_SLOTS; i++) begin
        if (slot_before[i] == SLOT_OPEN) begin
          bit all_done;
          all_done = 1'b1;
          for (int p = 0; p < SP_PIXELS; p++) begin
            if (slot_hitmap[i][p] && pixel[p] != PIXEL_DONE) all_done = 1'b0;
          end
          if (all_done && (sealing < 0 || slot_age[i] < slot_age[sealing])) sealing = i;
        end
      end
      if (sealing >= 0) begin
        int entry;
        entry = 0;
        slot_hit_data[sealing] = '0;
        for (int p = 0; p < SP_PIXELS; p++) begin
          if (slot_hitmap[sealing][p]) begin
            slot_hit_data[sealing][entry].tot  = TOT_BITS'(tot[p]);
            slot_hit_data[sealing][entry].fine = FINE_BITS'(fine[p]);
            entry++;
            released[p] = 1'b1;
          end
        end
        slot[sealing] = SLOT_SEALED;
      end

      // Move the waiting group into the first free slot
      for (int i = 0; i < N_SLOTS; i++) begin
        if (waiting && slot_before[i] == SLOT_EMPTY) begin
          slot[i]          = SLOT_OPEN;
          slot_age[i]      = waiting_age;
          slot_crossing[i] = waiting_crossing;
          slot_hitmap[i]   = waiting_hitmap;
          slot_before[i]   = SLOT_OPEN;
          waiting          = 1'b0;
          count_waited++;
        end
      end

      // Place the new group
      if (hits != '0 && !group_lost) begin
        bit placed;
        placed = 1'b0;
        for (int i = 0; i < N_SLOTS; i++) begin
          if (!placed && slot_before[i] == SLOT_EMPTY) begin
            slot[i]          = SLOT_OPEN;
            slot_age[i]      = next_age;
            slot_crossing[i] = sample_crossing;
            slot_hitmap[i]   = hits;
            placed           = 1'b1;
          end
        end
        if (!placed) begin
          waiting          = 1'b1;
          waiting_age      = next_age;
          waiting_crossing = sample_crossing;
          waiting_hitmap   = hits;
        end
        next_age++;
      end

      // Pixels
      for (int p = 0; p < SP_PIXELS; p++) begin
        case (pixel[p])
          PIXEL_IDLE: begin
            // The TDC saw no edge when the test pulse alone made the hit
            if (hits[p] && !group_lost) begin
              pixel[p] = PIXEL_COUNT;
              tot[p]   = 1;
              fine[p]  = own_sample[p] ? int'(fine_time[p]) : 0;
            end
          end
          PIXEL_COUNT: begin
            if (!sample[p]) begin
              pixel[p] = PIXEL_DONE;
            end else begin
              tot[p]++;
              if (tot[p] == TOT_MAX) begin
                pixel[p] = PIXEL_DONE;
                count_saturated++;
              end
            end
          end
          default: begin
            if (released[p]) pixel[p] = PIXEL_IDLE;
          end
        endcase
      end

      // Sample the next crossing with the configuration in force
      for (int p = 0; p < SP_PIXELS; p++) begin
        previous[p]   = sample[p];
        sample[p]     = discriminator[p] || (test_pulse && tp_enable[p]);
        own_sample[p] = discriminator[p];
      end
      sample_crossing = crossing;

      if (cfg_we) begin
        for (int p = 0; p < SP_PIXELS; p++) begin
          mask[p]      = cfg_data[2*p];
          tp_enable[p] = cfg_data[2*p+1];
        end
      end

      evaluate();
    endfunction

    function bit [2*SP_PIXELS-1:0] config_word();
      bit [2*SP_PIXELS-1:0] word;
      for (int p = 0; p < SP_PIXELS; p++) begin
        word[2*p]   = mask[p];
        word[2*p+1] = tp_enable[p];
      end
      return word;
    endfunction

  endclass

endpackage
