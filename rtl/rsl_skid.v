// Skid buffer register slice

module rsl_skid #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg  [WIDTH-1:0] main_data_reg;
  reg  [WIDTH-1:0] main_data_next;
  reg              main_valid_reg;
  reg              main_valid_next;
  reg  [WIDTH-1:0] skid_data_reg;
  reg  [WIDTH-1:0] skid_data_next;
  reg              skid_valid_reg;
  reg              skid_valid_next;

  wire             accept;
  wire             advance;

  // Ready is the registered skid slot being free
  assign s_ready = !skid_valid_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

  assign accept  = s_valid && !skid_valid_reg;
  assign advance = !main_valid_reg || m_ready;

  // Refill output slot, park input when stalled
  always @(*) begin
    main_data_next  = main_data_reg;
    main_valid_next = main_valid_reg;
    skid_data_next  = skid_data_reg;
    skid_valid_next = skid_valid_reg;

    if (advance) begin
      if (skid_valid_reg) begin
        main_data_next  = skid_data_reg;
        main_valid_next = 1'b1;
        skid_valid_next = 1'b0;
      end else begin
        main_valid_next = accept;
        if (accept) begin
          main_data_next = s_data;
        end
      end
    end else if (accept) begin
      skid_data_next  = s_data;
      skid_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      main_valid_reg <= main_valid_next;
      skid_valid_reg <= skid_valid_next;
    end
  end

  always @(posedge clk) begin
    main_data_reg <= main_data_next;
    skid_data_reg <= skid_data_next;
  end

endmodule
