rtl/apron_arm_ctrl.v
sva/apron_arm_ctrl_sva.sv
sva/apron_arm_ctrl_props_sva.sv
tests/unit/arm_ctrl/tb_arm_ctrl.sv
--top-module tb_arm_ctrl
