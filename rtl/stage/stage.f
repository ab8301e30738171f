rtl/stage/mi_stage_pkg.sv
rtl/stage/mi_em_bank.sv
rtl/stage/mi_em.sv
rtl/stage/mi_tcm.sv
rtl/stage/mi_sal.sv
rtl/stage/mi_act_op.sv
rtl/stage/mi_act.sv
rtl/stage/mi_stage_regs.sv
rtl/stage/mi_stage.sv
