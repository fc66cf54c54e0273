// Border checkers of the link proofs, every property asserted, on the receive decode path

bind dsn_rx_decode_path_formal dsn_border_arrival_window #(
    .CFG(dsn_fec_pkg::DSN_CFG_FORMAL),
    .rx_word_t(dsn_formal_pkg::rx_word_t),
    .ROLE(dsn_link_pkg::LINK_SIM)
) u_border_arrival_window (
    .clk          (clk),
    .rst_n        (rst_n),
    .word         (word),
    .arrival_ahead(word_valid_ahead_i)
);

bind dsn_rx_decode_path_formal dsn_border_arrival_store #(
    .CFG(dsn_fec_pkg::DSN_CFG_FORMAL),
    .row_syn_t(dsn_formal_pkg::row_syn_t),
    .col_load_t(dsn_formal_pkg::col_load_t),
    .blk_event_t(dsn_formal_pkg::blk_event_t),
    .ROLE(dsn_link_pkg::LINK_SIM),
    .LOAD_LAG(1)
) u_border_arrival_store (
    .clk     (clk),
    .rst_n   (rst_n),
    .row_syn (rows),
    .col_load(col),
    .complete(complete)
);

bind dsn_syndrome_store dsn_border_sched_store #(
    .CFG  (dsn_fec_pkg::DSN_CFG_FORMAL),
    .upd_t(dsn_formal_pkg::store_upd_t),
    .ROLE (dsn_link_pkg::LINK_SIM)
) u_border_sched_store (
    .clk          (clk),
    .rst_n        (rst_n),
    .tag_slot     (tag_slot_i),
    .tag_mapped   (tag_mapped_i),
    .col_valid    (col_valid_i),
    .col_slot     (col_slot_i),
    .clear_valid  (clear_valid_i),
    .clear_slot   (clear_slot_i),
    .own          (own_i),
    .upd          (upd_i),
    .arriving_slot(arriving_slot_i),
    .lane_ready   (lane_ready_o),
    .slot_busy    (slot_busy_o)
);

bind dsn_bch_decoder dsn_border_decoder_sched #(
    .CFG(dsn_fec_pkg::DSN_CFG_FORMAL),
    .req_t(dsn_fec_pkg::bch_req_t),
    .resp_t(dsn_fec_pkg::bch_resp_t),
    .ROLE(dsn_link_pkg::LINK_SIM)
) u_border_decoder_sched (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req_i),
    .resp (resp_o)
);

bind dsn_window_memory dsn_border_sched_window #(
    .CFG(dsn_fec_pkg::DSN_CFG_FORMAL),
    .flip_t(dsn_formal_pkg::flip_t),
    .ROLE(dsn_link_pkg::LINK_SIM)
) u_border_sched_window (
    .clk       (clk),
    .rst_n     (rst_n),
    .flip      (sc_flip_i),
    .flip_valid(sc_flip_valid_i),
    .flip_ready(sc_flip_ready_o)
);
