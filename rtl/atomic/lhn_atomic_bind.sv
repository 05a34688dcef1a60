// Binds the atomic unit assertions.
bind lhn_atomic lhn_atomic_chk u_atomic_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid         (in_valid),
    .in_trk           (in_trk),
    .in_op            (in_op),
    .in_size          (in_size),
    .in_offset        (in_offset),
    .in_target        (in_target),
    .in_target_poison (in_target_poison),
    .in_operand       (in_operand),
    .in_operand_poison(in_operand_poison),
    .out_valid        (out_valid),
    .out_trk          (out_trk),
    .out_line         (out_line),
    .out_line_poison  (out_line_poison),
    .out_old          (out_old),
    .out_old_poison   (out_old_poison),
    .out_applied      (out_applied)
);
