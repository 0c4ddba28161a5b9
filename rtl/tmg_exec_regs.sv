module tmg_exec_regs
  import tmg_pkg::*;
#(
    parameter int unsigned N_THR      = 8,
    parameter int unsigned READ_PORTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic host_seq_abort_i,

    input thread_pulse_t exec_regs_start_i,

    // read, same cycle
    input  logic [  THREAD_W-1:0]                exec_regs_read_thread_i,
    input  logic [READ_PORTS-1:0][REG_IDX_W-1:0] exec_regs_read_index_i,
    output logic [READ_PORTS-1:0][    REG_W-1:0] regs_exec_read_data_o,

    // write, visible to reads from the next cycle on
    input logic                 exec_regs_write_valid_i,
    input logic [ THREAD_W-1:0] exec_regs_write_thread_i,
    input logic [REG_IDX_W-1:0] exec_regs_write_index_i,
    input logic [    REG_W-1:0] exec_regs_write_data_i
);

  localparam int unsigned THREAD_SEL_W = (N_THR > 1) ? $clog2(N_THR) : 1;

  logic [N_THR-1:0][NUM_REGS-1:0][REG_W-1:0] regs_value_q;
  logic [N_THR-1:0][NUM_REGS-1:0] regs_valid_q;

  logic write_valid_q2;
  logic [THREAD_W-1:0] write_thread_q2;
  logic [REG_IDX_W-1:0] write_index_q2;
  logic [REG_W-1:0] write_data_q2;

  logic [NUM_REGS-1:0][REG_W-1:0] read_row_value;
  logic [NUM_REGS-1:0] read_row_valid;

  // write-back stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q2  <= 1'b0;
      write_thread_q2 <= '0;
      write_index_q2  <= '0;
    end else if (host_seq_abort_i) begin
      write_valid_q2 <= 1'b0;
    end else begin
      write_valid_q2 <= exec_regs_write_valid_i;
      if (exec_regs_write_valid_i) begin
        write_thread_q2 <= exec_regs_write_thread_i;
        write_index_q2  <= exec_regs_write_index_i;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (exec_regs_write_valid_i) begin
      write_data_q2 <= exec_regs_write_data_i;
    end
  end

  // register array
  for (genvar thread = 0; thread < N_THR; thread++) begin : g_thread
    logic thread_start;
    logic thread_write;

    assign thread_start = exec_regs_start_i.valid && (exec_regs_start_i.thread == THREAD_W'(thread));
    assign thread_write = write_valid_q2 && (write_thread_q2 == THREAD_W'(thread));

    for (genvar index = 0; index < NUM_REGS; index++) begin : g_reg
      logic reg_write;

      assign reg_write = thread_write && (write_index_q2 == REG_IDX_W'(index));

      always_ff @(posedge clk) begin
        if (reg_write) begin
          regs_value_q[thread][index] <= write_data_q2;
        end
      end

      // a start wins over a late write-back, so a started thread reads zero
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_valid_q[thread][index] <= 1'b0;
        end else if (host_seq_abort_i || thread_start) begin
          regs_valid_q[thread][index] <= 1'b0;
        end else if (reg_write) begin
          regs_valid_q[thread][index] <= 1'b1;
        end
      end
    end
  end

  // read with forwarding from write-back
  assign read_row_value = regs_value_q[exec_regs_read_thread_i[THREAD_SEL_W-1:0]];
  assign read_row_valid = regs_valid_q[exec_regs_read_thread_i[THREAD_SEL_W-1:0]];

  for (genvar port = 0; port < READ_PORTS; port++) begin : g_read
    logic [REG_IDX_W-1:0] index;
    logic forward;

    assign index = exec_regs_read_index_i[port];
    assign forward = write_valid_q2 &&
                     (write_thread_q2 == exec_regs_read_thread_i) &&
                     (write_index_q2 == index);

    always_comb begin
      if (forward) begin
        regs_exec_read_data_o[port] = write_data_q2;
      end else if (read_row_valid[index]) begin
        regs_exec_read_data_o[port] = read_row_value[index];
      end else begin
        regs_exec_read_data_o[port] = '0;
      end
    end
  end

endmodule
