// top: tb_gz_ftq_props
../../rtl/gz_pkg.sv
../../rtl/gz_ftq.sv
../../formal/gz_ftq_model.sv
gz_ftq_sva.sv
tb_gz_ftq_props.sv
