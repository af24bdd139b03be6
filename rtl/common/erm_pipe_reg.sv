// Valid/ready register slice that breaks the ready path with one skid entry
module erm_pipe_reg #(
    parameter type data_t = logic [7:0]
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in_data,
    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data
);

  logic  main_valid_q;
  logic  skid_valid_q;
  data_t main_data_q;
  data_t skid_data_q;
  logic  in_fire;
  logic  out_fire;

  assign in_ready  = !skid_valid_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;
  assign in_fire   = in_valid && in_ready;
  assign out_fire  = out_valid && out_ready;

  // valid state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_fire || !main_valid_q) begin
        main_valid_q <= skid_valid_q || in_fire;
      end
      if (out_fire || !main_valid_q) begin
        skid_valid_q <= 1'b0;
      end else if (in_fire) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // data
  always_ff @(posedge clk) begin
    if (out_fire || !main_valid_q) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (in_fire && main_valid_q && !out_fire) begin
      skid_data_q <= in_data;
    end
  end

endmodule
