dv/stage/tb_stage.sv
