typedef enum int {
  CODE_CLEAN,
  CODE_CORRECTED,
  CODE_UNCORRECTABLE,
  CODE_POISONED
} code_status_e;

typedef struct {
  code_status_e status;
  logic [63:0]  data;
} code_result_t;

localparam int CodeBitsPerWord = 72;

// poison inverts check bits 0 to 6 of the word's code, as the data integrity rules state
localparam logic [7:0] ModelPoisonPattern = 8'h7f;

// built from the definition of the code, not from the rtl table: data columns are the weight-3
// bytes in increasing order, then the rotations of 8'h1f; check bit r is column 8'h01 << r
function automatic logic [7:0] model_column(int position);
  int found;
  if (position >= 64) begin
    return 8'h01 << (position - 64);
  end
  if (position >= 56) begin
    logic [7:0] rotated;
    rotated = 8'h1f;
    for (int step = 0; step < position - 56; step++) begin
      rotated = {rotated[6:0], rotated[7]};
    end
    return rotated;
  end
  found = 0;
  for (int value = 0; value < 256; value++) begin
    if ($countones(value[7:0]) == 3) begin
      if (found == position) begin
        return value[7:0];
      end
      found++;
    end
  end
  return 8'h00;
endfunction

function automatic logic [7:0] model_encode(logic [63:0] data, logic poison);
  logic [7:0] check;
  check = '0;
  for (int position = 0; position < 64; position++) begin
    if (data[position]) begin
      check ^= model_column(position);
    end
  end
  return poison ? check ^ ModelPoisonPattern : check;
endfunction

// the codeword of one word as the position order used by model_column
function automatic logic [71:0] model_codeword(logic [63:0] data, logic poison);
  return {model_encode(data, poison), data};
endfunction

function automatic code_result_t model_decode(logic [71:0] codeword);
  code_result_t result;
  logic [7:0] syndrome;
  syndrome = '0;
  for (int position = 0; position < CodeBitsPerWord; position++) begin
    if (codeword[position]) begin
      syndrome ^= model_column(position);
    end
  end
  result.data = codeword[63:0];
  if (syndrome == 8'h00) begin
    result.status = CODE_CLEAN;
  end else if (syndrome == ModelPoisonPattern) begin
    result.status = CODE_POISONED;
  end else begin
    result.status = CODE_UNCORRECTABLE;
    for (int position = 0; position < CodeBitsPerWord; position++) begin
      if (model_column(position) == syndrome) begin
        result.status = CODE_CORRECTED;
        if (position < 64) begin
          result.data[position] = ~result.data[position];
        end
      end
    end
  end
  return result;
endfunction
