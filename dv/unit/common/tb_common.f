--top-module tb_common
rtl/common/iocb_skid_buffer.v
rtl/common/iocb_fifo.v
rtl/common/iocb_rr_arbiter.v
rtl/common/iocb_priority_picker.v
rtl/common/iocb_onehot_encoder.v
dv/unit/common/tb_stream_harness.sv
dv/unit/common/tb_fifo_instance.sv
dv/unit/common/tb_arbiter_instance.sv
dv/unit/common/tb_picker_instance.sv
dv/unit/common/tb_encoder_instance.sv
dv/unit/common/tb_common.sv
