// top: tb_gz_taint_props
-F ../../rtl/gz_taint.f
../../formal/gz_taint_model.sv
gz_taint_sva.sv
tb_gz_taint_props.sv
