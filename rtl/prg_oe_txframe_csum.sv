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

  // Ones' complement sums are kept as a pair of words whose ones' complement sum is the value.
  // A carry out of bit 15 weighs 2^16, which is 1 modulo 0xFFFF, so each 3:2 step rotates its
  // carries into bit 0 and costs one full adder. Only the last step of a sum propagates carries.
  typedef struct packed {
    logic [15:0] sum;
    logic [15:0] carry;
  } pair_t;

  function automatic pair_t compress(input logic [15:0] a, input logic [15:0] b,
                                     input logic [15:0] c);
    logic [15:0] majority;
    majority = (a & b) | (a & c) | (b & c);
    return '{sum: a ^ b ^ c, carry: {majority[14:0], majority[15]}};
  endfunction

  // End-around carry add, with both carry-in values computed at once
  function automatic logic [15:0] ones_add_select(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] plain;
    logic [15:0] plus_one;
    plain = 17'(a) + 17'(b);
    plus_one = a + b + 16'd1;
    return plain[16] ? plus_one : plain[15:0];
  endfunction

  function automatic logic [15:0] resolve(input pair_t pair);
    return ones_add_select(pair.sum, pair.carry);
  endfunction

  localparam logic [15:0] IP_FIXED = IP_FLAGS_DF + 16'(IP_HEADER_BYTES + TCP_HEADER_BYTES);
  localparam logic [15:0] TCP_FIXED = 16'(IP_PROTOCOL_TCP) + 16'(TCP_HEADER_BYTES)
      + {TCP_DATA_OFFSET, 8'(1 << TCP_ACK)};

  // CONSTANT TERMS
  // Register fields are static while frames are sent, so these sums may trail them. Each
  // connection keeps its whole IP header sum apart from the length, which leaves one add per
  // frame between the grant and the second beat.
  pair_t        local_pair;
  pair_t        fields_pair;
  pair_t        ip_pair;
  logic  [15:0] ip_const_r;
  logic  [15:0] tcp_const_r;
  logic  [15:0] conn_ip_sum_r[CONNECTIONS];

  always_comb begin
    local_pair = compress(i_local_ip[31:16], i_local_ip[15:0], IP_FIXED);
    fields_pair = compress(local_pair.sum, local_pair.carry, {i_ip_ttl, IP_PROTOCOL_TCP});
    ip_pair = compress(fields_pair.sum, fields_pair.carry, {IP_VERSION_IHL, i_ip_tos});
  end

  always_ff @(posedge i_clk) begin
    ip_const_r  <= resolve(ip_pair);
    tcp_const_r <= resolve(compress(i_local_ip[31:16], i_local_ip[15:0], TCP_FIXED));
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      conn_ip_sum_r[conn] <= resolve(
          compress(
              i_conn_setup[conn].remote_ip[31:16], i_conn_setup[conn].remote_ip[15:0], ip_const_r)
      );
    end
  end

  // CONNECTION LOOKUP
  logic [15:0] conn_ip_sum;

  always_comb begin
    o_setup = '0;
    conn_ip_sum = '0;
    for (int conn = 0; conn < CONNECTIONS; conn++) begin
      o_setup |= i_conn_setup[conn] & {$bits(conn_setup_t) {i_conn_select[conn]}};
      conn_ip_sum |= conn_ip_sum_r[conn] & {16{i_conn_select[conn]}};
    end
  end

  // STAGE A: IP CHECKSUM AND TCP TERMS
  logic  [15:0] length_flags;
  pair_t        level1          [3];
  pair_t        level2          [2];
  pair_t        level3          [2];
  pair_t        level4;
  pair_t        header_pair;
  pair_t        header_pair_r;
  logic         stage_b_valid_r;
  logic         stage_b_slot_r;

  always_comb begin
    o_ip_total_length = 16'(i_length) + 16'(IP_HEADER_BYTES + TCP_HEADER_BYTES);
    o_ip_checksum = ~ones_add_select(conn_ip_sum, 16'(i_length));

    // Eleven terms reduced to a pair in five carry-save levels
    length_flags = 16'(i_length) + ((i_length != '0) ? 16'(1 << TCP_PSH) : 16'd0);
    level1[0] = compress(i_seq[31:16], i_seq[15:0], length_flags);
    level1[1] = compress(i_ack[31:16], i_ack[15:0], tcp_const_r);
    level1[2] = compress(o_setup.remote_ip[31:16], o_setup.remote_ip[15:0], o_setup.local_port);
    level2[0] = compress(level1[0].sum, level1[0].carry, level1[1].sum);
    level2[1] = compress(level1[1].carry, level1[2].sum, level1[2].carry);
    level3[0] = compress(level2[0].sum, level2[0].carry, level2[1].sum);
    level3[1] = compress(level2[1].carry, o_setup.remote_port, o_setup.rcv_window);
    level4 = compress(level3[0].sum, level3[0].carry, level3[1].sum);
    header_pair = compress(level4.sum, level4.carry, level3[1].carry);
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      header_pair_r  <= header_pair;
      stage_b_slot_r <= i_start_slot;
    end
  end

  // STAGE B: HEADER SUM
  logic        stage_c_valid_r;
  logic        stage_c_slot_r;
  logic [15:0] header_sum_r;

  always_ff @(posedge i_clk) begin
    if (stage_b_valid_r) begin
      header_sum_r   <= resolve(header_pair_r);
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
  assign o_tcp_checksum = ~ones_add_select(header_sum_r, i_payload_sum);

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
