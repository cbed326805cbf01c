typedef enum int {
  L1_I = 0,
  L1_S = 1,
  L1_E = 2,
  L1_M = 3
} l1_state_e;

// the directory's view of one core, as far as the links show it
typedef enum int {
  PRES_ABSENT = 0,
  PRES_PRESENT = 1,
  PRES_LEAVING = 2
} presence_e;

localparam int unsigned FullWordMask = 8'hff;

function automatic line_data_t initial_line(line_addr_t line);
  line_data_t data;
  for (int w = 0; w < WordsPerLine; w++) begin
    data[w*64+:64] = {32'(line) ^ 32'h5aa5_0000, 16'(line >> 32), 8'hc3, 8'(w)};
  end
  return data;
endfunction

function automatic bit is_read_class(req_op_e op);
  return op == REQ_READ_SHARED || op == REQ_READ_UNIQUE || op == REQ_CLEAN_UNIQUE;
endfunction

function automatic bit rsp_has_data(rsp_op_e op);
  return op == RSP_GRANT_S || op == RSP_GRANT_E || op == RSP_IO_DATA;
endfunction

function automatic bit chance(int unsigned percent);
  return $urandom_range(99, 0) < percent;
endfunction

function automatic bit chance_pml(int unsigned per_mille);
  return $urandom_range(999, 0) < per_mille;
endfunction

function automatic logic [63:0] random_word();
  return {$urandom(), $urandom()};
endfunction

function automatic string state_name(l1_state_e state);
  case (state)
    L1_I: return "I";
    L1_S: return "S";
    L1_E: return "E";
    default: return "M";
  endcase
endfunction

// byte-masked merge of one 64-bit word
function automatic logic [63:0] merge_word(logic [63:0] old_word, logic [63:0] new_word,
                                           logic [7:0] mask);
  logic [63:0] result;
  result = old_word;
  for (int b = 0; b < 8; b++) begin
    if (mask[b]) result[b*8+:8] = new_word[b*8+:8];
  end
  return result;
endfunction

class svl2_tb_txn;
  int id;
  req_op_e op;
  line_addr_t line;
  longint created;
  longint first_sent;
  longint last_sent;
  longint first_beat;
  bit sent;
  bit retried;
  bit resend_queued;
  bit credited;
  part_id_t retry_part;
  part_id_t sent_part;
  longint retry_at;
  longint credited_at;
  bit part_valid;
  part_id_t part;
  bit cu_lost;
  bit timed_out;
  int retries;
  line_data_t wb_data;
  line_poison_t wb_poison;
  bit snooped;
endclass

class svl2_tb_cpu_op;
  int ticket;
  bit store;
  line_addr_t line;
  int word;
  logic [7:0] mask;
  logic [63:0] value;
  bit done;
  logic [63:0] load_data;
  bit load_poison;
  longint issued;
endclass

class svl2_tb_l1_line;
  l1_state_e state;
  line_data_t data;
  line_poison_t poison;
  svl2_tb_txn txn;
  svl2_tb_cpu_op waiters[$];
  bit unacked;
  int snoops_open;
endclass

class svl2_tb_rsp_msg;
  rsp_op_e op;
  txn_id_t txn;
  grant_id_t grant;
  part_id_t part;
  logic bank;
  line_data_t data;
  line_poison_t poison;
  longint first_beat;
endclass

class svl2_tb_snoop;
  svl2_snp_t snp;
  longint arrived;
endclass

class svl2_tb_snprsp;
  snoop_id_t id;
  line_addr_t line;
  snp_final_e final_state;
  bit dirty;
  line_data_t data;
  line_poison_t poison;
  longint created;
endclass

class svl2_tb_ack;
  grant_id_t grant;
  line_addr_t line;
  longint ready;
  longint created;
endclass
