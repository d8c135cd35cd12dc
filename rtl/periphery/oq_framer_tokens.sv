// =============================================================================
// oq_framer_tokens.sv : record and event item to nibble tokens
// =============================================================================

module oq_framer_tokens
  import oq_pkg::*;
#(
  localparam int HEADER_NIBBLES = 7,
  localparam int ITEM_NIBBLES   = HEADER_NIBBLES + 5 + HITMAP_W / 4 + 2 * SP_PIXELS + 1,
  localparam int ITEM_LEN_W     = $clog2(ITEM_NIBBLES + 1)
) (
  input  oq_out_kind_e                i_kind,
  input  logic                        i_inside,
  input  logic                        i_fine_time,
  input  oq_sorted_t                  i_data,
  input  logic [OFFSET_W-1:0]         i_offset,
  input  oq_event_head_t              i_head,
  input  oq_label_t                   i_label,
  input  oq_epoch_t                   i_epoch,
  output logic [4*ITEM_NIBBLES-1:0]   o_nibbles,
  output logic [ITEM_LEN_W-1:0]       o_length,
  output logic                        o_start,
  output logic                        o_end
);

  localparam int HITMAP_NIBBLES = HITMAP_W / 4;
  localparam int PACKET_FIXED   = 5 + HITMAP_NIBBLES;
  localparam int GAP_NIBBLES    = 11;
  localparam int OFFSET_NIBBLES = 2;
  localparam int EVENT_NIBBLES  = 13;
  localparam int TOKEN_NIBBLES  = PACKET_FIXED + 2 * SP_PIXELS;
  localparam int TOKEN_W        = 4 * TOKEN_NIBBLES;
  localparam int HEADER_W       = 4 * HEADER_NIBBLES;
  localparam int EVENT_W_BITS   = 4 * EVENT_NIBBLES;
  localparam int ITEM_W         = 4 * ITEM_NIBBLES;

  // Reverses the nibble order of a field so that its top nibble goes first
  function automatic logic [15:0] msn_first16(logic [15:0] value);
    return {value[3:0], value[7:4], value[11:8], value[15:12]};
  endfunction

  function automatic logic [7:0] msn_first8(logic [7:0] value);
    return {value[3:0], value[7:4]};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // The crossing time reaches the stream only as the label, and the event
  // head's own crossing time only through the epoch lookup
  oq_record_t            record;
  oq_event_head_t        head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0]            column;
  logic [7:0]            station;
  logic [HITMAP_W-1:0]   hitmap_sent;
  logic [HITS_W-1:0]     hits;
  logic [HIT_DATA_W-1:0] tot_sent;
  logic [HIT_DATA_W-1:0] hit_sent;
  logic [HIT_DATA_W-1:0] hits_sent;
  logic [ITEM_LEN_W-1:0] hit_nibbles;
  logic [TOKEN_W-1:0]    token;
  logic [ITEM_LEN_W-1:0] token_length;
  logic [HEADER_W-1:0]   header;
  logic [EVENT_W_BITS-1:0] event_header;
  logic [ITEM_W-1:0]     body;
  logic [ITEM_LEN_W-1:0] body_length;
  logic                  record_start;
  logic                  record_end;

  assign record  = i_data.record;
  assign head    = i_head;
  assign column  = 8'(record.column);
  assign station = 8'(record.station);
  assign hits    = hit_count(record.hitmap);

  // ---------------------------------------------------------------------------
  // Hitmap nibbles, most significant first
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < HITMAP_NIBBLES; i++) begin
      hitmap_sent[4*i+:4] = record.hitmap[HITMAP_W-4-4*i+:4];
    end
  end

  // Hit nibbles past the hit count are cleared so that they never reach
  // padding. Without fine time the ToT nibbles close up in the low half.
  always_comb begin
    tot_sent = '0;
    hit_sent = '0;
    for (int i = 0; i < SP_PIXELS; i++) begin
      if (i < int'(hits)) begin
        tot_sent[TOT_BITS*i+:TOT_BITS] = record.hit_data[i].tot;
        hit_sent[HIT_BITS*i+:HIT_BITS] = {record.hit_data[i].fine, record.hit_data[i].tot};
      end
    end
  end

  assign hits_sent   = i_fine_time ? hit_sent : tot_sent;
  assign hit_nibbles = i_fine_time ? ITEM_LEN_W'(2 * hits) : ITEM_LEN_W'(hits);

  // ---------------------------------------------------------------------------
  // Packet or gap token
  // ---------------------------------------------------------------------------

  always_comb begin
    token = '0;
    if (record.kind == REC_GAP) begin
      token[3:0]   = TOKEN_GAP;
      token[11:4]  = msn_first8(column);
      token[27:12] = msn_first16(gap_packets(record.hit_data));
      token[43:28] = msn_first16(gap_hits(record.hit_data));
      token_length = ITEM_LEN_W'(GAP_NIBBLES);
    end else begin
      token[3:0]                        = i_fine_time ? TOKEN_PACKET_FT : TOKEN_PACKET;
      token[11:4]                       = msn_first8(column);
      token[19:12]                      = msn_first8(station);
      token[20+:HITMAP_W]               = hitmap_sent;
      token[4*PACKET_FIXED+:HIT_DATA_W] = hits_sent;
      token_length                      = ITEM_LEN_W'(PACKET_FIXED) + hit_nibbles;
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing start and event start headers
  // ---------------------------------------------------------------------------

  assign header[7:0]   = BLOCK_CROSSING;
  assign header[11:8]  = {record.kind == REC_GAP, i_data.late, i_epoch};
  assign header[27:12] = msn_first16(16'(i_label));

  assign event_header[7:0]   = BLOCK_EVENT;
  assign event_header[11:8]  = {head.truncated, 1'b0, i_epoch};
  assign event_header[27:12] = msn_first16(16'(head.label));
  assign event_header[43:28] = msn_first16(16'(head.event_number));
  assign event_header[51:44] = msn_first8(8'(head.refused));

  // ---------------------------------------------------------------------------
  // Item body
  // ---------------------------------------------------------------------------

  // Inside an event a record has no crossing header, and the first record of
  // each offset is led by an offset token
  assign record_start = !i_inside && i_data.crossing_start;
  assign record_end   = !i_inside && i_data.crossing_end;

  always_comb begin
    body        = ITEM_W'(token);
    body_length = token_length;
    o_start     = 1'b0;
    o_end       = 1'b0;
    case (i_kind)
      OUT_EVENT_START: begin
        body        = ITEM_W'(event_header);
        body_length = ITEM_LEN_W'(EVENT_NIBBLES);
        o_start     = 1'b1;
      end
      OUT_EVENT_END: begin
        body        = '0;
        body_length = '0;
        o_end       = 1'b1;
      end
      default: begin
        if (record_start) begin
          body        = ITEM_W'({token, header});
          body_length = ITEM_LEN_W'(HEADER_NIBBLES) + token_length;
        end else if (i_inside && i_data.crossing_start) begin
          body        = ITEM_W'({token, 4'(i_offset), TOKEN_OFFSET});
          body_length = ITEM_LEN_W'(OFFSET_NIBBLES) + token_length;
        end
        o_start = record_start;
        o_end   = record_end;
      end
    endcase
    o_nibbles = body;
    o_length  = body_length;
    if (o_end) begin
      o_nibbles = body | (ITEM_W'(TOKEN_END) << (4 * body_length));
      o_length  = body_length + 1'b1;
    end
  end

endmodule
