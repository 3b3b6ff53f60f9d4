[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang hu_fifo.sv hu_fifo_prop.sv --top hu_fifo_prop -G Depth=3
depth4: read_slang hu_fifo.sv hu_fifo_prop.sv --top hu_fifo_prop -G Depth=4
prep -top hu_fifo_prop

[files]
rtl/common/hu_fifo.sv
formal/hu_fifo_prop.sv
