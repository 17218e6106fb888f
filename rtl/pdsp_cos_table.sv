// Quarter-wave cosine table, round((2^VALUE_W - 1)*cos(pi*j/2^INDEX_W)), built at elaboration.
module pdsp_cos_table #(
    parameter int VALUE_W = 8,
    parameter int INDEX_W = 9
) (
    input  logic [INDEX_W-1:0] i_index,  // 0 to 2^(INDEX_W-1)
    output logic [VALUE_W-1:0] o_value
);

  localparam int ENTRIES = 1 << (INDEX_W - 1);
  localparam real AMPLITUDE = real'((1 << VALUE_W) - 1);
  localparam real PI = 3.14159265358979323846;

  logic [VALUE_W-1:0] table_w[ENTRIES];

  for (genvar j = 0; j < ENTRIES; j++) begin : g_entry
    localparam logic [VALUE_W-1:0] VALUE = VALUE_W'(int'($floor(
        AMPLITUDE * $cos(PI * real'(j) / real'(2 * ENTRIES)) + 0.5
    )));
    assign table_w[j] = VALUE;
  end

  // The last entry is zero and is left out of the array, so that the flow's limit of 4,096
  // bits on an inferred memory holds up to 16-bit values.
  assign o_value = i_index[INDEX_W-1] ? '0 : table_w[i_index[INDEX_W-2:0]];

  // ASSERTIONS
  initial assert (VALUE_W >= 8 && VALUE_W <= 16 && INDEX_W >= 3 && INDEX_W <= 9);

endmodule
