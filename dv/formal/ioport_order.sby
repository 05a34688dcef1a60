[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
# The burst quota is scaled from 32 to 4 slots. The copy is removed when the
# substitution does not apply, so that the proof stops on a missing file.
!sed -e 's/DMA_QUOTA = 32;/DMA_QUOTA = 4;/' -e 's/SLOT_W = 5;/SLOT_W = 2;/' lhn_ioport_pkg.sv > lhn_ioport_pkg_scaled.sv
!grep -q 'DMA_QUOTA = 4;' lhn_ioport_pkg_scaled.sv && grep -q 'SLOT_W = 2;' lhn_ioport_pkg_scaled.sv || rm -f lhn_ioport_pkg_scaled.sv
read_slang --top lhn_ioport_order_fv lhn_pkg.sv lhn_ioport_pkg_scaled.sv lhn_ioport_order.sv lhn_ioport_order_fv.sv
prep -top lhn_ioport_order_fv

[files]
../../rtl/common/lhn_pkg.sv
../../rtl/ioport/lhn_ioport_pkg.sv
../../rtl/ioport/lhn_ioport_order.sv
lhn_ioport_order_fv.sv
