+incdir+rtl/include
rtl/common/iocb_onehot_encoder.v
rtl/common/iocb_priority_picker.v
rtl/iocb_snoop_engine.v
dv/unit/snoop_engine/tb_snoop_engine.sv
