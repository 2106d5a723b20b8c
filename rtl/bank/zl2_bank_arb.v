// Round-robin merge of several valid/ready sources onto one output. A grant
// that is not taken is held, so the output stays stable until it is taken.
module zl2_bank_arb #(
    parameter N = 2,
    parameter WIDTH = 8
) (
    input clk,
    input rst_n,
    input [N-1:0] s_valid,
    output [N-1:0] s_ready,
    input [N*WIDTH-1:0] s_data,
    output m_valid,
    input m_ready,
    output [WIDTH-1:0] m_data
);

  wire [N-1:0] rr_grant;
  reg [N-1:0] hold_reg;
  reg holding_reg;

  zl2_rr_arb #(
      .N(N)
  ) u_rr (
      .clk(clk),
      .rst_n(rst_n),
      .request(s_valid),
      .accept(m_valid && m_ready),
      .grant(rr_grant)
  );

  wire [N-1:0] grant = holding_reg ? hold_reg : rr_grant;

  reg [WIDTH-1:0] data_mux;
  always @(*) begin : select_data
    integer i;
    data_mux = {WIDTH{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        data_mux = s_data[i*WIDTH+:WIDTH];
      end
    end
  end

  assign m_valid = |(grant & s_valid);
  assign m_data = data_mux;
  assign s_ready = grant & {N{m_ready}};

  always @(posedge clk) begin
    if (!rst_n) begin
      holding_reg <= 1'b0;
      hold_reg <= {N{1'b0}};
    end else begin
      holding_reg <= m_valid && !m_ready;
      hold_reg <= grant;
    end
  end

endmodule
