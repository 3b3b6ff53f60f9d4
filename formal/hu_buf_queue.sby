[tasks]
cells2

[options]
mode prove

[engines]
abc pdr

[script]
read_slang hu_buf_queue.sv hu_buf_queue_prop.sv --top hu_buf_queue_prop -G Cells=2 -G NumQueues=2
prep -top hu_buf_queue_prop

[files]
rtl/buf/hu_buf_queue.sv
formal/hu_buf_queue_prop.sv
