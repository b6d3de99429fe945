[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ldr_link_rx_formal ldr_pkg.sv ldr_link_pkg.sv ldr_link_rx.sv ldr_link_rx_formal.sv
prep -top ldr_link_rx_formal

[files]
rtl/ldr_pkg.sv
rtl/ldr_link_pkg.sv
rtl/ldr_link_rx.sv
dv/link/formal/ldr_link_rx_formal.sv
