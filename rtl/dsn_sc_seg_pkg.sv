// Word geometry and tables of the staircase encoder and the arrival unit
package dsn_sc_seg_pkg;

  import dsn_fec_pkg::*;

  // Each function reads only some fields of the configuration
  // verilator lint_off UNUSEDSIGNAL

  // Bits to count to n - 1, at least one
  function automatic int unsigned sc_width(int unsigned n);
    return (n > 1) ? $clog2(n) : 1;
  endfunction

  function automatic int unsigned sc_slot_w(dsn_cfg_t cfg);
    return sc_width(frame_slots(cfg));
  endfunction

  function automatic int unsigned sc_row_w(dsn_cfg_t cfg);
    return sc_width(cfg.block_size);
  endfunction

  function automatic int unsigned sc_block_num_w(dsn_cfg_t cfg);
    return sc_width(mf_blocks(cfg));
  endfunction

  // Parity lanes. Frame rows and words both hold whole lanes, so every word starts its
  // lanes at the same bit.
  function automatic int unsigned sc_lane_offset(dsn_cfg_t cfg);
    return slot_bit_place(cfg, 0, row_info_bits(cfg)) % cfg.word_width % state_width(cfg);
  endfunction

  function automatic int unsigned sc_lanes(dsn_cfg_t cfg);
    return (cfg.word_width - sc_lane_offset(cfg)) / state_width(cfg);
  endfunction

  function automatic int unsigned sc_lane_depth(dsn_cfg_t cfg);
    return cfg.row_slots / sc_lanes(cfg);
  endfunction

  // Information segments of one word. A word cuts into at most as many slots as fit in it
  // plus one, all of one frame row.
  function automatic int unsigned sc_segments(dsn_cfg_t cfg);
    int unsigned cut;
    cut = (cfg.word_width + row_info_bits(cfg) - 2) / row_info_bits(cfg) + 1;
    return (cut < cfg.row_slots) ? cut : cfg.row_slots;
  endfunction

  // Fewest words from the one that ends the information of a slot to the one with its parity
  function automatic int unsigned sc_parity_distance(dsn_cfg_t cfg);
    int unsigned distance;
    int unsigned words;
    distance = frame_words(cfg);
    for (int unsigned slot = 0; slot < frame_slots(cfg); slot++) begin
      words = slot_bit_place(cfg, slot, row_info_bits(cfg)) / cfg.word_width -
          slot_bit_place(cfg, slot, row_info_bits(cfg) - 1) / cfg.word_width;
      if (words < distance) begin
        distance = words;
      end
    end
    return distance;
  endfunction

  // Rows below 0 that the slot of lane 0 can point at
  function automatic int unsigned sc_row_margin(dsn_cfg_t cfg);
    return sc_lanes(cfg) - 1;
  endfunction

  // Lane of the parity of frame slot `slot`, and its place among the slots of its frame
  // row that share the lane
  function automatic int unsigned slot_lane(dsn_cfg_t cfg, int unsigned slot);
    return (slot_bit_place(cfg, slot, row_info_bits(cfg)) % cfg.word_width - sc_lane_offset(cfg)) /
        state_width(cfg);
  endfunction

  function automatic int unsigned slot_depth(dsn_cfg_t cfg, int unsigned slot);
    return slot % cfg.row_slots / sc_lanes(cfg);
  endfunction

  // Syndromes of one bit at exponent e: S1, S3 and on to S(2t-1), from bit 0 up
  function automatic logic [29:0] sc_weight(dsn_cfg_t cfg, int unsigned exponent);
    logic [29:0] weight;
    int unsigned order;
    order  = (1 << cfg.field_degree) - 1;
    weight = '0;
    for (int unsigned j = 0; j < cfg.t; j++) begin
      weight |= 30'(dsn_bch_gf_pkg::gf_antilog(
                    cfg.field_degree, dsn_bch_gf_pkg::gf_t'((2 * j + 1) * exponent % order))) <<
          (cfg.field_degree * j);
    end
    return weight;
  endfunction

  // Row bit i sits at component position block_size + i, and the two check bits have no
  // syndrome
  function automatic logic [29:0] sc_row_weight(dsn_cfg_t cfg, int unsigned bit_index);
    if (bit_index + 2 >= cfg.block_size) begin
      return '0;
    end
    return sc_weight(cfg, position_exponent(cfg, cfg.block_size + bit_index));
  endfunction

  // Column-half position u is entry u + sc_row_margin, and entries past the block are zero
  function automatic logic [29:0] sc_column_weight(dsn_cfg_t cfg, int unsigned entry);
    if (entry >= cfg.block_size + sc_row_margin(cfg)) begin
      return '0;
    end
    return sc_weight(cfg, bch_len(cfg) - 1 + sc_row_margin(cfg) - entry);
  endfunction

  // Matrix of the product by alpha^(j (block_size wrap - step)), one column per input bit
  function automatic logic [99:0] sc_step(dsn_cfg_t cfg, int unsigned step, int unsigned wrap,
                                          int unsigned power);
    logic [99:0] matrix;
    int unsigned order;
    dsn_bch_gf_pkg::gf_t factor;
    order = (1 << cfg.field_degree) - 1;
    factor = dsn_bch_gf_pkg::gf_antilog(
        cfg.field_degree,
        dsn_bch_gf_pkg::gf_t'(power * (order + cfg.block_size * wrap - step) % order)
    );
    matrix = '0;
    for (int unsigned b = 0; b < cfg.field_degree; b++) begin
      matrix |= 100'(dsn_bch_gf_pkg::gf_mul(cfg.field_degree, factor, dsn_bch_gf_pkg::gf_t'(1 << b))
          ) << (cfg.field_degree * b);
    end
    return matrix;
  endfunction

  // BCH parity bits that syndrome bit `syn_bit` stands for: column syn_bit of the inverse of
  // the parity bits' syndrome matrix, found by elimination on the matrix and the identity
  // side by side
  function automatic logic [29:0] sc_parity_map(dsn_cfg_t cfg, int unsigned syn_bit);
    int unsigned bits;
    logic [29:0][59:0] rows;
    logic [29:0] column;
    logic [59:0] pivot_row;
    logic [29:0] map;
    bits = syn_width(cfg);
    rows = '0;
    for (int unsigned t = 0; t < bits; t++) begin
      column = sc_weight(cfg, bits - 1 - t);
      for (int unsigned b = 0; b < bits; b++) begin
        rows[b][t] = column[b];
      end
    end
    for (int unsigned b = 0; b < bits; b++) begin
      rows[b][bits+b] = 1'b1;
    end
    for (int unsigned col = 0; col < bits; col++) begin
      int unsigned pivot;
      pivot = col;
      for (int unsigned r = bits; r > col; r--) begin
        if (rows[r-1][col]) begin
          pivot = r - 1;
        end
      end
      pivot_row   = rows[pivot];
      rows[pivot] = rows[col];
      rows[col]   = pivot_row;
      for (int unsigned r = 0; r < bits; r++) begin
        if (r != col && rows[r][col]) begin
          rows[r] ^= rows[col];
        end
      end
    end
    map = '0;
    for (int unsigned t = 0; t < bits; t++) begin
      map[t] = rows[t][bits+syn_bit];
    end
    return map;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

endpackage
