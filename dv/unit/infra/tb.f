-f rtl/cm_l2.f
dv/unit/infra/tb_infra_fifo.sv
dv/unit/infra/tb_infra_credit.sv
dv/unit/infra/tb_infra_arbiter.sv
dv/unit/infra/tb_infra_ram_1p.sv
dv/unit/infra/tb_infra_ram_1r1w.sv
dv/unit/infra/tb_infra_secded.sv
dv/unit/infra/tb_infra.sv
