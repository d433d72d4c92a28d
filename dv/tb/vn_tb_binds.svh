bind vn_ingest vn_tb_monitor #(
    .WIDTH($bits(vn_eq_pkg::vn_grp_t)),
    .NAME ("grp")
) u_tb_mon_grp (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(grp_o.valid),
    .data_i (grp_o)
);

bind vn_ingest vn_tb_source_monitor u_tb_mon_source (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rec_start_i (rec_start_i),
    .beat_valid_i(beat_valid_i),
    .beat_ready_i(beat_ready_o),
    .beat_i      (beat_i)
);

bind vn_resampler vn_tb_monitor #(
    .WIDTH($bits(vn_eq_pkg::vn_vec_rs_t)),
    .NAME ("rs")
) u_tb_mon_rs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(vec_o.valid),
    .data_i (vec_o)
);

bind vn_mimo vn_tb_monitor #(
    .WIDTH($bits(vn_eq_pkg::vn_vec_mimo_t)),
    .NAME ("mimo")
) u_tb_mon_mimo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(vec_o.valid),
    .data_i (vec_o)
);

bind vn_butterfly vn_tb_monitor #(
    .WIDTH($bits(vn_eq_pkg::vn_vec_ceq_t)),
    .NAME ("bfly")
) u_tb_mon_bfly (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(vec_o.valid),
    .data_i (vec_o)
);

bind vn_foe vn_tb_monitor #(
    .WIDTH($bits(vn_eq_pkg::vn_vec_ceq_t)),
    .NAME ("foe")
) u_tb_mon_foe (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(vec_o.valid),
    .data_i (vec_o)
);

bind vn_bps vn_tb_monitor #(
    .WIDTH($bits(vn_eq_pkg::vn_vec_bps_t)),
    .NAME ("bps")
) u_tb_mon_bps (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(vec_o.valid),
    .data_i (vec_o)
);

bind vn_decide vn_tb_monitor #(
    .WIDTH($bits(vn_eq_pkg::vn_vec_out_t)),
    .NAME ("dec")
) u_tb_mon_dec (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(vec_o.valid),
    .data_i (vec_o)
);

bind vn_outq vn_tb_monitor #(
    .WIDTH($bits(vn_eq_pkg::vn_outq_entry_t)),
    .NAME ("outq")
) u_tb_mon_outq (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(entry_valid_o && entry_ready_i),
    .data_i (entry_o)
);

bind vn_mimo vn_tb_coef_monitor #(
    .INC_WIDTH($bits(vn_eq_pkg::vn_mimo_acc_t)),
    .WR_WIDTH (1),
    .LOOKAHEAD(1),
    .NAME     ("mimo")
) u_tb_mon_coef (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .vec_valid_i(vec_i.valid),
    .sor_i      (vec_i.side.sor),
    .leadin_i   (vec_i.side.leadin),
    .inc_valid_i(coef_inc_valid_i),
    .inc_i      (coef_inc_i),
    .wr_valid_i (1'b0),
    .wr_i       (1'b0)
);

bind vn_butterfly vn_tb_coef_monitor #(
    .INC_WIDTH($bits(vn_eq_pkg::vn_bfly_acc_t)),
    .WR_WIDTH ($bits(vn_eq_pkg::vn_bfly_acc_t)),
    .LOOKAHEAD(2),
    .NAME     ("bfly")
) u_tb_mon_coef (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .vec_valid_i(vec_i.valid),
    .sor_i      (vec_i.side.sor),
    .leadin_i   (vec_i.side.leadin),
    .inc_valid_i(coef_inc_valid_i),
    .inc_i      (coef_inc_i),
    .wr_valid_i (coef_wr_valid_i),
    .wr_i       (coef_wr_i)
);

bind vn_seq vn_tb_cover_seq u_tb_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_i         (push_i),
    .push_rej_i     (push_rej),
    .push_overflow_i(push_overflow),
    .commit_i       (commit_i),
    .abort_i        (abort_o),
    .busy_i         (busy_q),
    .commit_rej_i   (commit_rej),
    .rec_start_i    (rec_start_q),
    .rec_desc_i     (rec_desc_q),
    .rec_cfg_i      (rec_cfg_q)
);

bind vn_adapt_ctl vn_tb_cover_ctl u_tb_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .decide_i (decide),
    .restart_i(restart),
    .change_i (change),
    .below_i  (below6_q),
    .fire_i   (upd_q.fire),
    .stage_i  (stage_q),
    .cal_end_i(cal_end_i)
);

bind vn_adapt_cal vn_tb_cover_cal u_tb_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .read_i(read),
    .weak_i(read_weak)
);
