-DSYNTHESIS
ram_macro_models.sv
-F tb_eam_ram.f
