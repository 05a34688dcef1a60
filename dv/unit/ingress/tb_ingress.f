rtl/common/lhn_pkg.sv
rtl/common/lhn_ingress_if.sv
rtl/common/lhn_csr_if.sv
rtl/common/lhn_fifo.sv
rtl/common/lhn_fifo_chk.sv
rtl/common/lhn_fifo_bind.sv
rtl/common/lhn_rr_arb.sv
rtl/common/lhn_rr_arb_chk.sv
rtl/common/lhn_rr_arb_bind.sv
rtl/common/lhn_ram_1r1w.sv
rtl/common/lhn_ram_1r1w_chk.sv
rtl/common/lhn_ram_1r1w_bind.sv
rtl/ingress/lhn_ingress_retry.sv
rtl/ingress/lhn_ingress_credit.sv
rtl/ingress/lhn_ingress_reject.sv
rtl/ingress/lhn_ingress_age.sv
rtl/ingress/lhn_ingress_slots.sv
rtl/ingress/lhn_ingress_admit.sv
rtl/ingress/lhn_ingress.sv
rtl/ingress/lhn_ingress_chk.sv
rtl/ingress/lhn_ingress_bind.sv
dv/unit/ingress/tb_ingress.sv
