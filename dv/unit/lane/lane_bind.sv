// Lane trigger checks in every lane of the testbench

bind aq_seq_lane aq_lane_play_props u_play_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .act_play       (act_play),
    .act_shelve     (act_shelve),
    .act_feedforward(act_feedforward),
    .clear          (clear),
    .meas_ready_i   (meas_ready_i),
    .play_valid_o   (play_valid_o),
    .ff_valid_o     (ff_valid_o)
);
