// the read data register of every memory answer, in the fetch, envelope and readout units
bind tmg_mem_answer tmg_gate_chk #(
    .WIDTH(DATA_W)
) u_data_gate_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .gate_en_i   (clk_en),
    .bank_write_i(read_i),
    .bank_i      (rdata_q)
);
