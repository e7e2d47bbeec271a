[options]
splitnets on

[gold]
read_slang -I ../../../rtl/include ../../../rtl/common/iocb_onehot_encoder.v ../../../rtl/common/iocb_priority_picker.v ../../../rtl/iocb_snoop_engine.v --top iocb_snoop_engine -G WRITE_TRACKERS=8 -G READ_TRACKERS=8
hierarchy -check -top iocb_snoop_engine
proc
flatten
memory -nomap

[gate]
read_slang -I ../M12/rtl/include ../M12/rtl/common/iocb_onehot_encoder.v ../M12/rtl/common/iocb_priority_picker.v ../M12/rtl/iocb_snoop_engine.v --top iocb_snoop_engine -G WRITE_TRACKERS=8 -G READ_TRACKERS=8
hierarchy -check -top iocb_snoop_engine
proc
flatten
memory -nomap

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
