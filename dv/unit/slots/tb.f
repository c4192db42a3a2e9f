+incdir+rtl
rtl/cm_pkg.sv
rtl/cm_locator_slots.sv
dv/unit/slots/tb_slots.sv
