// Youngest older in-flight store whose key matches, as a one-hot pick
//
// Candidates come oldest first, so the highest matching position is the
// youngest. The caller applies the pick with an AND-OR, which lets it compare
// each candidate with the load before the select.

module obl_verify_forward #(
    parameter int unsigned CANDIDATES = 8,
    parameter int unsigned KEY_W = 7
) (
    input  logic [CANDIDATES-1:0]            candidate_live,
    input  logic [CANDIDATES-1:0][KEY_W-1:0] candidate_key,
    input  logic [     KEY_W-1:0]            key,
    output logic [CANDIDATES-1:0]            pick
);

  logic [CANDIDATES-1:0] match;
  logic [CANDIDATES-1:0] younger_match;

  always_comb begin
    for (int index = 0; index < CANDIDATES; index++) begin
      match[index] = candidate_live[index] && candidate_key[index] == key;
    end
    younger_match[CANDIDATES-1] = 1'b0;
    for (int index = CANDIDATES - 2; index >= 0; index--) begin
      younger_match[index] = younger_match[index+1] || match[index+1];
    end
    pick = match & ~younger_match;
  end

endmodule
