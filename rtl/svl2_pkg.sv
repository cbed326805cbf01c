package svl2_pkg;

  // fixed message field widths
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetBits = 6;
  localparam int unsigned LineBits = 512;
  localparam int unsigned BeatBits = 256;
  localparam int unsigned BeatsPerLine = 2;
  localparam int unsigned WordsPerBeat = 4;
  localparam int unsigned WordsPerLine = 8;
  localparam int unsigned MaxPaBits = 40;
  localparam int unsigned MaxLineAddrBits = MaxPaBits - LineOffsetBits;
  localparam int unsigned MaxCores = 4;
  localparam int unsigned MaxBanks = 2;
  localparam int unsigned MaxMshrIdBits = 4;
  localparam int unsigned MaxWbufIdBits = 3;
  localparam int unsigned MaxGrantIdBits = 2;
  localparam int unsigned TxnIdBits = 6;
  localparam int unsigned PartIdBits = 3;
  localparam int unsigned NumParts = 8;
  localparam int unsigned RequesterIdBits = 3;
  localparam int unsigned AxiIdBits = 1 + MaxMshrIdBits;
  localparam int unsigned IoAxiIdBits = 4;
  localparam int unsigned IoDataBits = 128;

  // requester numbers: cores first, then the io bridge and the maintenance sequencer
  localparam int unsigned RequesterIo = 4;
  localparam int unsigned RequesterCmo = 5;

  typedef logic [MaxLineAddrBits-1:0] line_addr_t;
  typedef logic [TxnIdBits-1:0] txn_id_t;
  typedef logic [PartIdBits-1:0] part_id_t;
  typedef logic [RequesterIdBits-1:0] requester_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [WordsPerLine-1:0] line_poison_t;
  typedef logic [BeatBits-1:0] beat_data_t;
  typedef logic [WordsPerBeat-1:0] beat_poison_t;

  // configuration
  typedef struct packed {
    int unsigned cores;
    int unsigned banks;
    int unsigned sets;
    int unsigned ways;
    int unsigned mshrs;
    int unsigned wbufs;
    int unsigned wait_entries;
    int unsigned grant_entries;
    int unsigned rsp_slots;
    int unsigned rd_req_slots;
    int unsigned wr_req_slots;
    int unsigned snprsp_slots;
    int unsigned ack_slots;
    int unsigned partitions;
    int unsigned pa_bits;
    int unsigned failed_wr_entries;
    int unsigned scrub_entries;
    int unsigned io_enable;
  } svl2_cfg_t;

  localparam svl2_cfg_t CfgFull = '{
      cores: 4,
      banks: 2,
      sets: 512,
      ways: 16,
      mshrs: 16,
      wbufs: 8,
      wait_entries: 16,
      grant_entries: 4,
      rsp_slots: 4,
      rd_req_slots: 4,
      wr_req_slots: 2,
      snprsp_slots: 2,
      ack_slots: 4,
      partitions: 8,
      pa_bits: 40,
      failed_wr_entries: 4,
      scrub_entries: 2,
      io_enable: 0
  };

  localparam svl2_cfg_t CfgFullIo = '{
      cores: 4,
      banks: 2,
      sets: 512,
      ways: 16,
      mshrs: 16,
      wbufs: 8,
      wait_entries: 16,
      grant_entries: 4,
      rsp_slots: 4,
      rd_req_slots: 4,
      wr_req_slots: 2,
      snprsp_slots: 2,
      ack_slots: 4,
      partitions: 8,
      pa_bits: 40,
      failed_wr_entries: 4,
      scrub_entries: 2,
      io_enable: 1
  };

  localparam svl2_cfg_t CfgPnr = '{
      cores: 4,
      banks: 2,
      sets: 128,
      ways: 8,
      mshrs: 4,
      wbufs: 2,
      wait_entries: 4,
      grant_entries: 2,
      rsp_slots: 1,
      rd_req_slots: 2,
      wr_req_slots: 1,
      snprsp_slots: 1,
      ack_slots: 2,
      partitions: 8,
      pa_bits: 40,
      failed_wr_entries: 2,
      scrub_entries: 1,
      io_enable: 0
  };

  // small simulation build, forces evictions, races and full pools
  localparam svl2_cfg_t CfgSmall = '{
      cores: 4,
      banks: 2,
      sets: 4,
      ways: 4,
      mshrs: 4,
      wbufs: 2,
      wait_entries: 2,
      grant_entries: 2,
      rsp_slots: 1,
      rd_req_slots: 2,
      wr_req_slots: 1,
      snprsp_slots: 1,
      ack_slots: 2,
      partitions: 8,
      pa_bits: 40,
      failed_wr_entries: 2,
      scrub_entries: 1,
      io_enable: 0
  };

  localparam svl2_cfg_t CfgSmallIo = '{
      cores: 4,
      banks: 2,
      sets: 4,
      ways: 4,
      mshrs: 4,
      wbufs: 2,
      wait_entries: 2,
      grant_entries: 2,
      rsp_slots: 1,
      rd_req_slots: 2,
      wr_req_slots: 1,
      snprsp_slots: 1,
      ack_slots: 2,
      partitions: 8,
      pa_bits: 40,
      failed_wr_entries: 2,
      scrub_entries: 1,
      io_enable: 1
  };

  localparam svl2_cfg_t CfgFormal = '{
      cores: 2,
      banks: 1,
      sets: 2,
      ways: 2,
      mshrs: 2,
      wbufs: 1,
      wait_entries: 2,
      grant_entries: 1,
      rsp_slots: 1,
      rd_req_slots: 1,
      wr_req_slots: 1,
      snprsp_slots: 1,
      ack_slots: 1,
      partitions: 2,
      pa_bits: 16,
      failed_wr_entries: 1,
      scrub_entries: 1,
      io_enable: 0
  };

  // build selected by the file list or the layout flow
`ifdef SVL2_PNR
  localparam svl2_cfg_t CfgDefault = CfgPnr;
`elsif SVL2_IO
  localparam svl2_cfg_t CfgDefault = CfgFullIo;
`else
  localparam svl2_cfg_t CfgDefault = CfgFull;
`endif

  // derived widths
  // a maintenance step never reads memory, so its retry credit reserves no token
  function automatic logic credit_needs_token(requester_t src);
    return src != requester_t'(RequesterCmo);
  endfunction

  function automatic int unsigned idx_bits(int unsigned n);
    return (n > 1) ? $clog2(n) : 1;
  endfunction

  function automatic int unsigned bank_bits(int unsigned banks);
    return (banks > 1) ? $clog2(banks) : 0;
  endfunction

  function automatic int unsigned tag_bits(int unsigned pa_bits, int unsigned banks,
                                           int unsigned sets);
    return pa_bits - LineOffsetBits - bank_bits(banks) - idx_bits(sets);
  endfunction

  // core port opcodes
  typedef enum logic [2:0] {
    REQ_READ_SHARED = 3'd0,
    REQ_READ_UNIQUE = 3'd1,
    REQ_CLEAN_UNIQUE = 3'd2,
    REQ_WRITE_BACK = 3'd3,
    REQ_EVICT = 3'd4,
    REQ_IO_READ = 3'd5,
    REQ_IO_WRITE = 3'd6
  } req_op_e;

  typedef enum logic [2:0] {
    RSP_GRANT_S = 3'd0,
    RSP_GRANT_E = 3'd1,
    RSP_GRANT_E_DATALESS = 3'd2,
    RSP_COMP = 3'd3,
    RSP_RETRY = 3'd4,
    RSP_CREDIT = 3'd5,
    RSP_IO_DATA = 3'd6
  } rsp_op_e;

  typedef enum logic {
    SNP_SHARED = 1'b0,
    SNP_INV = 1'b1
  } snp_op_e;

  typedef enum logic {
    FINAL_I = 1'b0,
    FINAL_S = 1'b1
  } snp_final_e;

  typedef struct packed {
    logic bank;
    logic [MaxGrantIdBits-1:0] entry;
  } grant_id_t;

  typedef struct packed {
    logic bank;
    logic [MaxMshrIdBits-1:0] mshr;
    logic victim;
  } snoop_id_t;

  // core port flits, one 256-bit beat each
  typedef struct packed {
    req_op_e op;
    txn_id_t txn;
    line_addr_t line;
    logic part_valid;
    part_id_t part;
    logic credited;
    logic last;
    beat_poison_t poison;
    beat_data_t data;
  } svl2_req_t;

  typedef struct packed {
    rsp_op_e op;
    txn_id_t txn;
    grant_id_t grant;
    part_id_t part;
    logic bank;
    logic beat;
    logic last;
    beat_poison_t poison;
    beat_data_t data;
  } svl2_rsp_t;

  typedef struct packed {
    snp_op_e op;
    line_addr_t line;
    snoop_id_t id;
  } svl2_snp_t;

  typedef struct packed {
    snoop_id_t id;
    snp_final_e final_state;
    logic dirty;
    logic last;
    beat_poison_t poison;
    beat_data_t data;
  } svl2_snprsp_t;

  typedef struct packed {grant_id_t grant;} svl2_ack_t;

  // internal: tag pipe operation kinds
  typedef enum logic [3:0] {
    OP_REQ = 4'd0,
    OP_WRITE = 4'd1,
    OP_FILL = 4'd2,
    OP_SNPDONE = 4'd3,
    OP_GRANT = 4'd4,
    OP_VREAD = 4'd5,
    OP_SCRUB = 4'd6,
    OP_CMO = 4'd7,
    OP_CREDIT = 4'd8,
    OP_IO_WRITE = 4'd9
  } pipe_kind_e;

  // a whole request as the port hands it to a bank, and as the wait pool keeps it
  typedef struct packed {
    requester_t src;
    req_op_e op;
    txn_id_t txn;
    line_addr_t line;
    part_id_t part;
    logic credited;
  } svl2_bank_req_t;

  typedef struct packed {
    line_poison_t poison;
    line_data_t   data;
  } svl2_line_t;

  // port to bank: read-class requests and writes with their line; strb marks the written
  // bytes of an io write and is ignored on every other op
  typedef struct packed {
    svl2_bank_req_t req;
    logic [LineBytes-1:0] strb;
    svl2_line_t line_data;
  } svl2_port_op_t;

  // maintenance operations (CMO_CTRL fields)
  typedef enum logic [1:0] {
    CMO_CLEAN = 2'd0,
    CMO_INV = 2'd1,
    CMO_CLEAN_INV = 2'd2
  } cmo_op_e;

  typedef enum logic [1:0] {
    CMO_BY_ADDR = 2'd0,
    CMO_BY_SET_WAY = 2'd1,
    CMO_BY_ALL = 2'd2
  } cmo_by_e;

  // sequencer to bank: one step on a line by address, or on one way of one set
  typedef struct packed {
    cmo_op_e op;
    logic by_way;
    line_addr_t line;
    logic [15:0] set;
    logic [7:0] way;
    part_id_t part;
    logic credited;
  } svl2_cmo_step_t;

  // bank to sequencer: RSP_COMP ends a step, RSP_RETRY refuses it and RSP_CREDIT allows one
  // credited resend for the partition. A RETRY names the refused step's operation and line,
  // because a step that waited on a lock can be refused long after later steps were sent.
  typedef struct packed {
    rsp_op_e op;
    part_id_t part;
    cmo_op_e cmo;
    line_addr_t line;
  } svl2_cmo_rsp_t;

  // a maintenance step inside a bank is a request of RequesterCmo whose txn field carries the
  // operation, so that it can wait in the wait pool and be replayed like a core request
  typedef struct packed {
    logic [TxnIdBits-4:0] zero;
    logic by_way;
    cmo_op_e op;
  } svl2_cmo_txn_t;

  // mshr unit to tag pipe: internal passes
  typedef struct packed {
    pipe_kind_e kind;
    logic [MaxMshrIdBits-1:0] mshr;
    logic replay;
    logic rsv;
    svl2_bank_req_t req;
    logic fill_err;
    logic [MaxCores-1:0] snp_keep;
    logic snp_dirty;
    logic [15:0] way;
    logic [MaxWbufIdBits-1:0] wbuf;
    line_addr_t victim_line;
  } svl2_mshr_op_t;

  // tag pipe S4 to the mshr unit
  typedef enum logic [1:0] {
    WAIT_LINE   = 2'd0,
    WAIT_VICTIM = 2'd1,
    WAIT_PINNED = 2'd2
  } wait_kind_e;

  typedef struct packed {
    logic alloc;
    logic takeover;
    logic [MaxMshrIdBits-1:0] mshr;
    svl2_bank_req_t req;
    logic [15:0] way;
    logic needs_fill;
    logic needs_snoop;
    logic victim_valid;
    line_addr_t victim_line;
    part_id_t victim_part;
    logic victim_needs_wbuf;
    logic victim_dirty;
    logic victim_needs_snoop;
    logic [MaxCores-1:0] victim_pres;
    logic victim_excl;
    logic wait_valid;
    wait_kind_e wait_kind;
    logic [MaxMshrIdBits-1:0] wait_holder;
    logic done;
    logic deferred;
    logic replay_done;
    pipe_kind_e kind;
    // io
    logic io_write;
    logic io_install;
    logic io_base;
  } svl2_mshr_cmd_t;

  // tag pipe to the credit, quota and token units: what the op in s4 takes or gives back
  // this cycle (every field is low when s4 is empty)
  typedef struct packed {
    logic credited;
    logic alloc;
    logic takeover;
    logic wait_entry;
    logic fill;
    logic done;
    logic no_token;
    logic [MaxMshrIdBits-1:0] mshr;
    part_id_t part;
  } svl2_adm_event_t;

  // what the op in s3 may take this cycle, before its decision is known
  typedef struct packed {
    logic alloc;
    logic wait_entry;
    logic fill;
    part_id_t part;
  } svl2_adm_hint_t;

  // tag pipe S4 to the snoop unit
  typedef struct packed {
    logic valid;
    logic [MaxMshrIdBits-1:0] mshr;
    line_addr_t line;
    snp_op_e op;
    logic [MaxCores-1:0] targets;
    logic victim_valid;
    line_addr_t victim_line;
    logic [MaxCores-1:0] victim_targets;
  } svl2_snoop_cmd_t;

  // tag pipe S4 to the data unit
  typedef enum logic [1:0] {
    DATA_NONE = 2'd0,
    DATA_READ = 2'd1,
    DATA_WRITE = 2'd2,
    DATA_WRITE_FWD = 2'd3
  } data_kind_e;

  // write outcome reported to the port at S4
  typedef enum logic [1:0] {
    WR_DONE = 2'd0,
    WR_PARK = 2'd1
  } wr_outcome_e;

  // full response message, staged per core per bank
  typedef struct packed {
    rsp_op_e op;
    txn_id_t txn;
    grant_id_t grant;
    part_id_t part;
    logic has_data;
    svl2_line_t line_data;
  } svl2_rsp_msg_t;

  typedef struct packed {
    data_kind_e kind;
    logic [15:0] set;
    logic [15:0] way;
    line_addr_t line;
    svl2_line_t wdata;
    logic rsp_valid;
    requester_t rsp_dest;
    svl2_rsp_msg_t rsp;
    logic wbuf_valid;
    logic [MaxWbufIdBits-1:0] wbuf;
    // io
    logic io_base_valid;
    logic [MaxMshrIdBits-1:0] io_base_mshr;
  } svl2_data_cmd_t;

  // whole snoop response as the port hands it to a bank
  typedef struct packed {
    logic [1:0] core;
    snoop_id_t id;
    snp_final_e final_state;
    logic dirty;
    svl2_line_t line_data;
  } svl2_snprsp_msg_t;

  // error status types
  typedef enum logic [2:0] {
    ERR_NONE = 3'd0,
    ERR_ECC_UNCORR = 3'd1,
    ERR_FILL_SLVERR = 3'd2,
    ERR_FILL_DECERR = 3'd3,
    ERR_WB_RESP = 3'd4,
    ERR_WB_POISON = 3'd5,
    ERR_FAILED_WR_OVF = 3'd6,
    ERR_CMO = 3'd7
  } err_type_e;

  // error injection: flip one or two data or check bits of one word on a bank's next data write
  typedef struct packed {
    logic       arm;
    logic       two_bits;
    logic       check;
    logic [2:0] word;
    logic [5:0] bit_index;
  } svl2_ecc_inject_t;

  // internal passes that may take a bank's s1 in a row while the port has an op to offer
  localparam int unsigned PortLossLimit = 4;

  // Poison is stored as check bits 0 to 6 inverted. The pattern has odd weight and is neither a
  // column nor a check bit, so poison with one more flipped bit has an even nonzero syndrome.
  localparam logic [7:0] PoisonSyndrome = 8'h7f;

  // (72,64) hsiao code: data bit i is covered by the check bits set in SecdedColumns[i]. Columns
  // 0-55 are every weight-3 byte in increasing order, 56-63 the rotations of 8'h1f, so each check
  // bit covers 26 data bits.
  localparam int unsigned SecdedDataBits = 64;
  localparam int unsigned SecdedCheckBits = 8;
  // verilog_format: off
  localparam logic [SecdedCheckBits-1:0] SecdedColumns[SecdedDataBits] = '{
      8'h07, 8'h0b, 8'h0d, 8'h0e, 8'h13, 8'h15, 8'h16, 8'h19,
      8'h1a, 8'h1c, 8'h23, 8'h25, 8'h26, 8'h29, 8'h2a, 8'h2c,
      8'h31, 8'h32, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h49,
      8'h4a, 8'h4c, 8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62,
      8'h64, 8'h68, 8'h70, 8'h83, 8'h85, 8'h86, 8'h89, 8'h8a,
      8'h8c, 8'h91, 8'h92, 8'h94, 8'h98, 8'ha1, 8'ha2, 8'ha4,
      8'ha8, 8'hb0, 8'hc1, 8'hc2, 8'hc4, 8'hc8, 8'hd0, 8'he0,
      8'h1f, 8'h3e, 8'h7c, 8'hf8, 8'hf1, 8'he3, 8'hc7, 8'h8f
  };
  // verilog_format: on

endpackage
