// Receive deframer. Departing frame words are rotated so that their payload bytes sit at
// their place in a client word, and a client word is sent when the frame word that holds
// its last byte departs. Its flags come from the row flags of the staircase blocks that
// its bits lie in, or from the RS results of its frame rows. Only frames that arrived in
// multiframe lock are delivered, and only their first N payload words.
module dsn_rx_deframer
  import dsn_fec_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The deframer has no build-time options
    parameter dsn_cfg_t CFG = DSN_CFG,
    // verilator lint_on UNUSEDPARAM
    parameter type dep_word_t = dsn_fec_pkg::dep_word_t
) (
    input  logic                       clk,
    // Assertions sample rst_n in disable iff, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_n,
    // verilator lint_on SYNCASYNCNET
    input  dep_word_t                  dep_i,
    input  blk_flags_t                 sc_flags_i,
    // RS rows are kept by frame tag, so the MFAS of the flags is not used
    // verilator lint_off UNUSEDSIGNAL
    input  rs_row_flag_t               rs_flags_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       tvalid_o,
    output logic         [ WORD_W-1:0] tdata_o,
    output logic                       tlast_o,
    output logic         [TUSER_W-1:0] tuser_o
);

  localparam int unsigned PAYLOAD_ROW_BYTES = INFO_BYTES - OH_BYTES;
  localparam int unsigned POS_W = $clog2(WORD_BYTES);
  localparam int unsigned SPAN_W = POS_W + 1;
  localparam int unsigned CLIENT_W = $clog2(PAYLOAD_WORDS);
  localparam int unsigned SLOT_W = $clog2(SLOTS_PER_FRAME);
  localparam int unsigned BLOCK_W = $clog2(BLOCKS_PER_MF);
  localparam int unsigned MAX_SLOTS = 3;
  localparam int unsigned ROW_SUM_W = BLOCK_ROW_W + 1;
  localparam int unsigned FRAME_ROW_W = $clog2(FRAME_ROWS);
  localparam int unsigned RS_FRAMES = 16;
  localparam int unsigned RS_FRAME_W = $clog2(RS_FRAMES);
  localparam int unsigned BLOCKS_KEPT = 1 << BLOCK_TAG_W;

  // Payload of each frame word
  typedef struct packed {
    logic                   has_payload;
    logic [FRAME_ROW_W-1:0] frame_row;
    logic [POS_W-1:0]       start;        // client byte of the first payload byte
    logic [SPAN_W-1:0]      length;       // payload bytes in the word
    logic [CLIENT_W-1:0]    client;       // client word of the first payload byte
  } word_map_t;

  // Slots touched by each client word
  typedef struct packed {
    logic [SLOT_W-1:0] first_slot;
    logic [1:0]        slots;
  } client_map_t;

  // First block row of each frame of the multiframe
  typedef struct packed {
    logic [BLOCK_W-1:0]     block;
    logic [BLOCK_ROW_W-1:0] row;
  } frame_map_t;

  typedef word_map_t [FRAME_WORDS-1:0] word_table_t;
  typedef client_map_t [PAYLOAD_WORDS-1:0] client_table_t;
  typedef frame_map_t [MF_FRAMES-1:0] frame_table_t;

  // Tables are built at elaboration, so their divisions never reach the netlist
  function automatic word_table_t build_word_table();
    word_table_t table_out;
    table_out = '0;
    for (int w = 0; w < int'(FRAME_WORDS); w++) begin
      for (int r = 0; r < int'(FRAME_ROWS); r++) begin
        int first_byte;
        int last_byte;
        int payload;
        first_byte = (WORD_BYTES * w > ROW_BYTES * r + OH_BYTES) ? WORD_BYTES * w
            : ROW_BYTES * r + OH_BYTES;
        last_byte = (WORD_BYTES * w + WORD_BYTES - 1 < ROW_BYTES * r + INFO_BYTES - 1)
            ? WORD_BYTES * w + WORD_BYTES - 1 : ROW_BYTES * r + INFO_BYTES - 1;
        if (first_byte <= last_byte) begin
          payload = PAYLOAD_ROW_BYTES * r + first_byte - ROW_BYTES * r - OH_BYTES;
          table_out[w].has_payload = 1'b1;
          table_out[w].frame_row = FRAME_ROW_W'(r);
          table_out[w].start = POS_W'(payload % WORD_BYTES);
          table_out[w].length = SPAN_W'(last_byte - first_byte + 1);
          table_out[w].client = CLIENT_W'(payload / WORD_BYTES);
        end
      end
    end
    return table_out;
  endfunction

  function automatic int slot_of_payload_bit(int payload_bit);
    int row;
    int row_bit;
    row = payload_bit / (8 * PAYLOAD_ROW_BYTES);
    row_bit = payload_bit - 8 * PAYLOAD_ROW_BYTES * row + 8 * OH_BYTES;
    return SLOTS_PER_ROW * row + row_bit / SLOT_INFO_BITS;
  endfunction

  function automatic client_table_t build_client_table();
    client_table_t table_out;
    for (int i = 0; i < int'(PAYLOAD_WORDS); i++) begin
      int first;
      int last;
      first = slot_of_payload_bit(WORD_W * i);
      last = slot_of_payload_bit(WORD_W * i + WORD_W - 1);
      table_out[i].first_slot = SLOT_W'(first);
      table_out[i].slots = 2'(last - first + 1);
    end
    return table_out;
  endfunction

  function automatic frame_table_t build_frame_table();
    frame_table_t table_out;
    for (int f = 0; f < int'(MF_FRAMES); f++) begin
      table_out[f].block = BLOCK_W'((SLOTS_PER_FRAME * f) / BLOCK_SIZE);
      table_out[f].row   = BLOCK_ROW_W'((SLOTS_PER_FRAME * f) % BLOCK_SIZE);
    end
    return table_out;
  endfunction

  localparam word_table_t WORD_MAP = build_word_table();
  localparam client_table_t CLIENT_MAP = build_client_table();
  localparam frame_table_t FRAME_MAP = build_frame_table();

  function automatic logic [WORD_W-1:0] rotate_to_client(logic [WORD_W-1:0] data,
                                                         logic [FRAME_ROW_W-1:0] frame_row);
    // Payload of frame row r sits 16 (3 - r) bytes behind its client byte place
    int unsigned amount;
    amount = 8 * 16 * (FRAME_ROWS - 1 - 32'(frame_row));
    return (data << amount) | (data >> (WORD_W - amount));
  endfunction

  // Stage 1: table lookup and rotation
  logic                          s1_valid;
  logic                          s1_early;
  logic                          s1_locked;
  fec_mode_e                     s1_mode;
  logic      [ WORD_INDEX_W-1:0] s1_index;
  logic      [FRAME_INDEX_W-1:0] s1_frame;
  logic      [              7:0] s1_count;
  // The frame row is used ahead of this register
  // verilator lint_off UNUSEDSIGNAL
  word_map_t                     s1_map;
  // verilator lint_on UNUSEDSIGNAL
  logic      [       WORD_W-1:0] s1_rotated;
  word_map_t                     lookup_map;

  assign lookup_map = (32'(dep_i.word_index) < FRAME_WORDS) ? WORD_MAP[dep_i.word_index] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_early <= 1'b0;
      s1_locked <= 1'b0;
      s1_mode <= MODE_STAIRCASE;
      s1_index <= '0;
      s1_frame <= '0;
      s1_count <= '0;
      s1_map <= '0;
    end else begin
      s1_valid <= dep_i.valid;
      if (dep_i.valid) begin
        // A word of a frame whose mode was not known is flagged as if it left early
        s1_early <= dep_i.early || dep_i.mode_unknown;
        s1_locked <= dep_i.mf_locked;
        s1_mode <= dep_i.mode;
        s1_index <= dep_i.word_index;
        s1_frame <= dep_i.frame_index;
        s1_count <= dep_i.data[8*OH_COUNT_BYTE+:8];
        s1_map <= lookup_map;
      end
    end
  end

  always_ff @(posedge clk) begin
    s1_rotated <= rotate_to_client(dep_i.data, lookup_map.frame_row);
  end

  // Frame starts that departed, the RS decoder's frame tag of the word in stage 1. Every
  // word that arrives departs once and in order, so this matches the count at arrival.
  logic [FRAME_TAG_W-1:0] departed_frames;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      departed_frames <= '0;
    end else if (dep_i.valid && dep_i.word_index == '0) begin
      departed_frames <= departed_frames + 1'b1;
    end
  end

  // Stage 2: frame state and byte gathering
  logic                          frame_active;
  logic      [ WORD_INDEX_W-1:0] frame_expect;
  logic      [       CLIENT_W:0] frame_count;
  logic                          frame_bad;
  logic      [FRAME_INDEX_W-1:0] frame_index;
  fec_mode_e                     frame_mode;
  logic      [       WORD_W-1:0] gather;
  logic                          gather_early;

  logic                          active_now;
  logic      [       CLIENT_W:0] count_now;
  logic                          bad_now;
  logic      [   WORD_BYTES-1:0] this_bytes;
  logic      [   WORD_BYTES-1:0] next_bytes;
  logic      [       WORD_W-1:0] this_mask;
  logic      [       WORD_W-1:0] next_mask;
  logic      [         SPAN_W:0] span_end;
  logic                          completes;
  logic      [       WORD_W-1:0] client_word;
  logic                          client_early;
  logic                          start_frame;

  assign start_frame = s1_index == '0;
  assign bad_now = start_frame ? s1_count > 8'(PAYLOAD_WORDS) : frame_bad;
  assign count_now = start_frame ? (bad_now ? (CLIENT_W + 1)'(PAYLOAD_WORDS)
      : (CLIENT_W + 1)'(s1_count)) : frame_count;
  assign active_now = start_frame ? s1_locked : frame_active && s1_index == frame_expect;
  assign span_end = (SPAN_W + 1)'(s1_map.start) + (SPAN_W + 1)'(s1_map.length);
  assign completes = s1_map.has_payload && span_end >= (SPAN_W + 1)'(WORD_BYTES);

  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      this_bytes[b] = s1_map.has_payload && b >= int'(s1_map.start) && b < int'(span_end);
      next_bytes[b] = s1_map.has_payload && b + int'(WORD_BYTES) < int'(span_end);
      this_mask[8*b+:8] = {8{this_bytes[b]}};
      next_mask[8*b+:8] = {8{next_bytes[b]}};
    end
  end

  assign client_word  = (start_frame ? '0 : gather) | (s1_rotated & this_mask);
  assign client_early = (!start_frame && gather_early) || (s1_early && s1_map.has_payload);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active <= 1'b0;
      frame_expect <= '0;
      frame_count  <= '0;
      frame_bad    <= 1'b0;
      frame_index  <= '0;
      frame_mode   <= MODE_STAIRCASE;
      gather_early <= 1'b0;
    end else if (s1_valid) begin
      frame_active <= active_now;
      frame_expect <= s1_index + 1'b1;
      frame_count  <= count_now;
      frame_bad    <= bad_now;
      if (start_frame) begin
        frame_index <= s1_frame;
        frame_mode  <= s1_mode;
      end
      gather_early <= completes ? s1_early && (|next_bytes) : client_early;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      gather <= completes ? (s1_rotated & next_mask) : client_word;
    end
  end

  // Stage 3: client word found
  logic                          s2_valid;
  logic      [       WORD_W-1:0] s2_data;
  logic      [     CLIENT_W-1:0] s2_client;
  logic      [FRAME_INDEX_W-1:0] s2_frame;
  logic      [  FRAME_TAG_W-1:0] s2_frame_tag;
  fec_mode_e                     s2_mode;
  logic                          s2_early;
  logic                          s2_bad;
  logic                          s2_last;
  logic                          emit;

  assign emit = s1_valid && completes && active_now && (CLIENT_W + 1)'(s1_map.client) < count_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid     <= 1'b0;
      s2_client    <= '0;
      s2_frame     <= '0;
      s2_frame_tag <= '0;
      s2_mode      <= MODE_STAIRCASE;
      s2_early     <= 1'b0;
      s2_bad       <= 1'b0;
      s2_last      <= 1'b0;
    end else begin
      s2_valid     <= emit;
      s2_client    <= s1_map.client;
      s2_frame     <= start_frame ? s1_frame : frame_index;
      s2_frame_tag <= departed_frames;
      s2_mode      <= start_frame ? s1_mode : frame_mode;
      s2_early     <= client_early;
      s2_bad       <= bad_now;
      s2_last      <= (CLIENT_W + 1)'(s1_map.client) + 1'b1 == count_now;
    end
  end

  always_ff @(posedge clk) begin
    s2_data <= client_word;
  end

  // Stage 4: slots and frame start row
  logic                          s3_valid;
  logic        [     WORD_W-1:0] s3_data;
  logic        [   CLIENT_W-1:0] s3_client;
  logic        [FRAME_TAG_W-1:0] s3_frame_tag;
  fec_mode_e                     s3_mode;
  logic                          s3_early;
  logic                          s3_bad;
  logic                          s3_last;
  client_map_t                   s3_slots;
  frame_map_t                    s3_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid     <= 1'b0;
      s3_client    <= '0;
      s3_frame_tag <= '0;
      s3_mode      <= MODE_STAIRCASE;
      s3_early     <= 1'b0;
      s3_bad       <= 1'b0;
      s3_last      <= 1'b0;
      s3_slots     <= '0;
      s3_start     <= '0;
    end else begin
      s3_valid     <= s2_valid;
      s3_client    <= s2_client;
      s3_frame_tag <= s2_frame_tag;
      s3_mode      <= s2_mode;
      s3_early     <= s2_early;
      s3_bad       <= s2_bad;
      s3_last      <= s2_last;
      s3_slots     <= (32'(s2_client) < PAYLOAD_WORDS) ? CLIENT_MAP[s2_client] : '0;
      s3_start     <= (32'(s2_frame) < MF_FRAMES) ? FRAME_MAP[s2_frame] : '0;
    end
  end

  always_ff @(posedge clk) begin
    s3_data <= s2_data;
  end

  // Stage 5: block tag and row of each slot
  logic                                         s4_valid;
  logic      [     WORD_W-1:0]                  s4_data;
  logic                                         s4_first;
  logic      [FRAME_TAG_W-1:0]                  s4_frame_tag;
  fec_mode_e                                    s4_mode;
  logic                                         s4_early;
  logic                                         s4_bad;
  logic                                         s4_last;
  logic      [  MAX_SLOTS-1:0]                  s4_used;
  logic      [  MAX_SLOTS-1:0][BLOCK_TAG_W-1:0] s4_tag;
  logic      [  MAX_SLOTS-1:0][BLOCK_ROW_W-1:0] s4_row;
  logic      [FRAME_ROW_W-1:0]                  s4_first_row;
  logic      [FRAME_ROW_W-1:0]                  s4_last_row;

  logic      [  MAX_SLOTS-1:0][BLOCK_TAG_W-1:0] slot_tag;
  logic      [  MAX_SLOTS-1:0][BLOCK_ROW_W-1:0] slot_row;
  logic      [FRAME_ROW_W-1:0]                  last_slot_row;

  always_comb begin
    for (int j = 0; j < int'(MAX_SLOTS); j++) begin
      logic [ROW_SUM_W-1:0] sum;
      logic [  BLOCK_W-1:0] block;
      sum   = ROW_SUM_W'(s3_start.row) + ROW_SUM_W'(s3_slots.first_slot) + ROW_SUM_W'(j);
      block = s3_start.block;
      if (sum >= ROW_SUM_W'(BLOCK_SIZE)) begin
        sum   = sum - ROW_SUM_W'(BLOCK_SIZE);
        block = block + 1'b1;
      end
      slot_tag[j] = block[BLOCK_TAG_W-1:0];
      slot_row[j] = BLOCK_ROW_W'(sum);
    end
    last_slot_row = FRAME_ROW_W'((s3_slots.first_slot + SLOT_W'(s3_slots.slots) - 1'b1)
        >> (SLOT_W - FRAME_ROW_W));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid     <= 1'b0;
      s4_first     <= 1'b0;
      s4_frame_tag <= '0;
      s4_mode      <= MODE_STAIRCASE;
      s4_early     <= 1'b0;
      s4_bad       <= 1'b0;
      s4_last      <= 1'b0;
      s4_used      <= '0;
      s4_tag       <= '0;
      s4_row       <= '0;
      s4_first_row <= '0;
      s4_last_row  <= '0;
    end else begin
      s4_valid     <= s3_valid;
      s4_first     <= s3_client == '0;
      s4_frame_tag <= s3_frame_tag;
      s4_mode      <= s3_mode;
      s4_early     <= s3_early;
      s4_bad       <= s3_bad;
      s4_last      <= s3_last;
      for (int j = 0; j < int'(MAX_SLOTS); j++) begin
        s4_used[j] <= j < int'(s3_slots.slots);
      end
      s4_tag       <= slot_tag;
      s4_row       <= slot_row;
      s4_first_row <= s3_slots.first_slot[SLOT_W-1-:FRAME_ROW_W];
      s4_last_row  <= last_slot_row;
    end
  end

  always_ff @(posedge clk) begin
    s4_data <= s3_data;
  end

  // Staircase row flags by block tag
  logic [BLOCKS_KEPT-1:0]                 block_known;
  logic [BLOCKS_KEPT-1:0]                 block_protected;
  logic [BLOCKS_KEPT-1:0][BLOCK_SIZE-1:0] block_bad_rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_known     <= '0;
      block_protected <= '0;
    end else if (sc_flags_i.valid) begin
      block_known[sc_flags_i.block]     <= 1'b1;
      block_protected[sc_flags_i.block] <= sc_flags_i.protected_block;
    end
  end

  always_ff @(posedge clk) begin
    if (sc_flags_i.valid) begin
      block_bad_rows[sc_flags_i.block] <= sc_flags_i.bad_row;
    end
  end

  // RS results by frame tag and frame row. The MFAS would not do as the key, because the
  // frames of a new MFAS sequence after a flush can take the places of frames that are
  // still in the window.
  typedef struct packed {
    logic                   known;
    logic [FRAME_TAG_W-1:0] frame_tag;
    logic                   decoded;
    logic                   uncorrectable;
  } rs_entry_t;

  rs_entry_t [RS_FRAMES-1:0][FRAME_ROWS-1:0] rs_rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_rows <= '0;
    end else if (rs_flags_i.valid) begin
      rs_rows[rs_flags_i.frame_tag[RS_FRAME_W-1:0]][rs_flags_i.frame_row] <= '{
          known: 1'b1,
          frame_tag: rs_flags_i.frame_tag,
          decoded: rs_flags_i.decoded,
          uncorrectable: |rs_flags_i.uncorrectable
      };
    end
  end

  // Flags
  logic      sc_uncorrectable;
  logic      sc_unprotected;
  logic      rs_uncorrectable;
  logic      rs_unprotected;
  rs_entry_t rs_first;
  rs_entry_t rs_last;

  always_comb begin
    sc_uncorrectable = 1'b0;
    sc_unprotected   = 1'b0;
    for (int j = 0; j < int'(MAX_SLOTS); j++) begin
      logic [(1<<BLOCK_ROW_W)-1:0] rows;
      rows = (1 << BLOCK_ROW_W)'(block_bad_rows[s4_tag[j]]);
      if (s4_used[j]) begin
        if (!block_known[s4_tag[j]] || !block_protected[s4_tag[j]]) begin
          sc_unprotected = 1'b1;
        end
        if (block_known[s4_tag[j]] && rows[s4_row[j]]) begin
          sc_uncorrectable = 1'b1;
        end
      end
    end
  end

  assign rs_first = rs_rows[s4_frame_tag[RS_FRAME_W-1:0]][s4_first_row];
  assign rs_last = rs_rows[s4_frame_tag[RS_FRAME_W-1:0]][s4_last_row];
  assign rs_unprotected = !(rs_first.known && rs_first.frame_tag == s4_frame_tag
      && rs_first.decoded) || !(rs_last.known && rs_last.frame_tag == s4_frame_tag
      && rs_last.decoded);
  assign rs_uncorrectable = (rs_first.known && rs_first.frame_tag == s4_frame_tag
      && rs_first.uncorrectable) || (rs_last.known && rs_last.frame_tag == s4_frame_tag
      && rs_last.uncorrectable);

  // Output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_o <= 1'b0;
      tlast_o  <= 1'b0;
      tuser_o  <= '0;
    end else begin
      tvalid_o <= s4_valid;
      tlast_o  <= s4_valid && s4_last;
      tuser_o  <= '0;
      if (s4_valid) begin
        tuser_o[TUSER_FRAME_START] <= s4_first;
        tuser_o[TUSER_RS_MODE]     <= s4_mode == MODE_RS;
        if (s4_mode == MODE_RS) begin
          tuser_o[TUSER_UNCORRECTABLE] <= s4_bad || rs_uncorrectable;
          tuser_o[TUSER_UNPROTECTED]   <= s4_early || rs_unprotected;
        end else begin
          tuser_o[TUSER_UNCORRECTABLE] <= s4_bad || sc_uncorrectable;
          tuser_o[TUSER_UNPROTECTED]   <= s4_early || sc_unprotected;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    tdata_o <= s4_data;
  end

`ifndef SYNTHESIS
  a_tvalid_payload :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> 32'(s2_client) < PAYLOAD_WORDS);

  a_tlast_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tlast_o |-> tvalid_o);

  a_tuser_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !tvalid_o |-> tuser_o == '0);

  // A row flag must not take the entry of a frame that has still to depart. The tag
  // difference wraps, and values of 128 and more are rows that come after their frame
  // started to depart.
  logic [FRAME_TAG_W-1:0] rs_tag_ahead;
  assign rs_tag_ahead = rs_flags_i.frame_tag - departed_frames;

  a_rs_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) rs_flags_i.valid |->
      32'(rs_tag_ahead) < RS_FRAMES - 1 || 32'(rs_tag_ahead) >= 128);

  a_slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> s3_slots.slots != '0);

`endif

endmodule
