[tasks]
cells4

[options]
mode prove

[engines]
abc pdr

[script]
read_slang hu_buf_free.sv hu_buf_free_prop.sv --top hu_buf_free_prop -G Cells=4
prep -top hu_buf_free_prop

[files]
rtl/buf/hu_buf_free.sv
formal/hu_buf_free_prop.sv
