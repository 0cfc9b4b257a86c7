// Connection lookup and IP and TCP header checksums of the frame being prepared.
module prg_oe_txframe_csum
  import prg_oe_pkg::*;
#(
    parameter int unsigned CONNECTIONS = 8
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [           31:0] i_local_ip,
    input  logic        [            7:0] i_ip_ttl,
    input  logic        [            7:0] i_ip_tos,
    input  conn_setup_t                   i_conn_setup     [CONNECTIONS],
    // Frame fields, from registers, in the cycle after the grant
    input  logic                          i_start,
    input  logic                          i_start_slot,
    input  logic        [CONNECTIONS-1:0] i_conn_select,
    input  logic        [   LENGTH_W-1:0] i_length,
    input  logic        [      SEQ_W-1:0] i_seq,
    input  logic        [      SEQ_W-1:0] i_ack,
    output conn_setup_t                   o_setup,
    output logic        [           15:0] o_ip_total_length,
    output logic        [           15:0] o_ip_checksum,
    // TCP checksum, three cycles after the grant
    output logic                          o_tcp_valid,
    output logic                          o_tcp_slot,
    input  logic        [      SUM_W-1:0] i_payload_sum,
    output logic        [           15:0] o_tcp_checksum
);

  // Ones' complement sum of three words, carries folded twice
  function automatic logic [15:0] ones_sum3(input logic [15:0] a, input logic [15:0] b,
                                            input logic [15:0] c);
    logic [17:0] total;
    logic [16:0] folded;
    total  = 18'(a) + 18'(b) + 18'(c);
    folded = 17'(total[15:0]) + 17'(total[17:16]);
    return folded[15:0] + 16'(folded[16]);
  endfunction

  localparam logic [15:0] IP_FIXED = IP_FLAGS_DF + 16'(IP_HEADER_BYTES + TCP_HEADER_BYTES);
  localparam logic [15:0] TCP_FIXED = 16'(IP_PROTOCOL_TCP) + 16'(TCP_HEADER_BYTES)
      + {TCP_DATA_OFFSET, 8'(1 << TCP_ACK)};

  // CONSTANT TERMS
  // Register fields are static while frames are sent, so these sums trail them by two cycles.
  logic [15:0] local_ip_sum_r;
  logic [15:0] ip_fields_r;
  logic [15:0] ip_const_r;
  logic [15:0] tcp_const_r;
  logic [15:0] remote_ip_sum_r[CONNECTIONS];

  always_ff @(posedge i_clk) begin
    local_ip_sum_r <= ones_add(i_local_ip[31:16], i_local_ip[15:0]);
    ip_fields_r <= ones_sum3({IP_VERSION_IHL, i_ip_tos}, {i_ip_ttl, IP_PROTOCOL_TCP}, IP_FIXED);
    ip_const_r <= ones_add(ip_fields_r, local_ip_sum_r);
    tcp_const_r <= ones_add(local_ip_sum_r, TCP_FIXED);
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      remote_ip_sum_r[conn] <=
          ones_add(i_conn_setup[conn].remote_ip[31:16], i_conn_setup[conn].remote_ip[15:0]);
    end
  end

  // CONNECTION LOOKUP
  logic [15:0] remote_ip_sum;

  always_comb begin
    o_setup = '0;
    remote_ip_sum = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      o_setup |= i_conn_setup[conn] & {$bits(conn_setup_t) {i_conn_select[conn]}};
      remote_ip_sum |= remote_ip_sum_r[conn] & {16{i_conn_select[conn]}};
    end
  end

  // STAGE A: IP CHECKSUM AND FRAME TERMS
  logic [15:0] length_flags;

  always_comb begin
    o_ip_total_length = 16'(i_length) + 16'(IP_HEADER_BYTES + TCP_HEADER_BYTES);
    o_ip_checksum = ~ones_sum3(ip_const_r, remote_ip_sum, 16'(i_length));
    length_flags = 16'(i_length) + ((i_length != '0) ? 16'(1 << TCP_PSH) : 16'd0);
  end

  logic        stage_b_valid_r;
  logic        stage_b_slot_r;
  logic [15:0] seq_part_r;
  logic [15:0] ack_part_r;
  logic [15:0] remote_ip_part_r;
  logic [15:0] local_port_r;
  logic [15:0] remote_port_r;
  logic [15:0] window_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      seq_part_r       <= ones_sum3(i_seq[31:16], i_seq[15:0], length_flags);
      ack_part_r       <= ones_sum3(i_ack[31:16], i_ack[15:0], tcp_const_r);
      remote_ip_part_r <= remote_ip_sum;
      local_port_r     <= o_setup.local_port;
      remote_port_r    <= o_setup.remote_port;
      window_r         <= o_setup.rcv_window;
      stage_b_slot_r   <= i_start_slot;
    end
  end

  // STAGE B: HEADER SUM
  logic        stage_c_valid_r;
  logic        stage_c_slot_r;
  logic [15:0] frame_part_r;
  logic [15:0] conn_part_r;

  always_ff @(posedge i_clk) begin
    if (stage_b_valid_r) begin
      frame_part_r   <= ones_sum3(seq_part_r, ack_part_r, window_r);
      conn_part_r    <= ones_sum3(remote_ip_part_r, local_port_r, remote_port_r);
      stage_c_slot_r <= stage_b_slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_b_valid_r <= 1'b0;
      stage_c_valid_r <= 1'b0;
    end else begin
      stage_b_valid_r <= i_start;
      stage_c_valid_r <= stage_b_valid_r;
    end
  end

  // STAGE C: PAYLOAD SUM
  assign o_tcp_valid = stage_c_valid_r;
  assign o_tcp_slot = stage_c_slot_r;
  assign o_tcp_checksum = ~ones_sum3(frame_part_r, conn_part_r, i_payload_sum);

  // ASSERTIONS
`ifndef SYNTHESIS
  // A new frame may enter only once the previous one has left the pipeline
  one_frame_in_pipeline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !stage_b_valid_r && !stage_c_valid_r);

  start_selects_one_connection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> $onehot(i_conn_select));
`endif

endmodule
