// Types, record layouts, reason codes and stage numbers shared by the gate.
package prg_pkg;

  // WIDTHS
  localparam int unsigned DATA_W = 128;
  localparam int unsigned CSR_ADDR_W = 12;
  localparam int unsigned CSR_DATA_W = 32;
  localparam int unsigned QUANTITY_W = 32;
  localparam int unsigned PRICE_W = 32;
  localparam int unsigned TOKEN_W = 16;
  localparam int unsigned ACCOUNT_FIELD_W = 8;
  localparam int unsigned INSTRUMENT_FIELD_W = 16;
  localparam int unsigned LEDGER_W = 48;
  localparam int unsigned NOTIONAL_W = 64;
  localparam int unsigned BUCKET_W = 16;
  localparam int unsigned WINDOW_W = 48;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned REASON_W = 5;
  localparam int unsigned REPORT_TYPE_W = 3;
  localparam int unsigned MAX_ACCOUNTS = 64;
  localparam int unsigned OOT_WAYS = 4;

  // RECORD FORMAT
  localparam logic [7:0] RECORD_VERSION = 8'h01;
  localparam logic [7:0] ORDER_LENGTH = 8'd64;
  localparam logic [7:0] REPORT_LENGTH = 8'd32;
  localparam int unsigned REPORT_BEATS = 2;
  localparam logic [7:0] SIDE_BUY = 8'd0;
  localparam logic [7:0] SIDE_SELL = 8'd1;

  // Beat 0 of an order. The reject record reuses it with the reason in the length byte.
  typedef struct packed {
    logic signed [PRICE_W-1:0]     price;
    logic [QUANTITY_W-1:0]         quantity;
    logic [TOKEN_W-1:0]            token;
    logic [INSTRUMENT_FIELD_W-1:0] instrument;
    logic [ACCOUNT_FIELD_W-1:0]    account;
    logic [7:0]                    side;
    logic [7:0]                    length;
    logic [7:0]                    version;
  } order_beat_t;

  // Beat 0 of an execution report
  typedef struct packed {
    logic signed [PRICE_W-1:0] fill_price;
    logic [QUANTITY_W-1:0]     fill_quantity;
    logic [TOKEN_W-1:0]        token;
    logic [23:0]               reserved;
    logic [7:0]                report_type;
    logic [7:0]                length;
    logic [7:0]                version;
  } report_beat_t;

  // REJECT REASONS, LOWEST CODE WINS
  typedef enum logic [REASON_W-1:0] {
    REASON_NONE             = 5'd0,
    REASON_FRAMING          = 5'd1,
    REASON_VERSION          = 5'd2,
    REASON_LENGTH           = 5'd3,
    REASON_ACCOUNT          = 5'd4,
    REASON_INSTRUMENT       = 5'd5,
    REASON_SIDE             = 5'd6,
    REASON_ZERO_QUANTITY    = 5'd7,
    REASON_KILL             = 5'd8,
    REASON_ACCOUNT_KILL     = 5'd9,
    REASON_HALT             = 5'd10,
    REASON_NO_REFERENCE     = 5'd11,
    REASON_COLLAR           = 5'd12,
    REASON_MAX_QUANTITY     = 5'd13,
    REASON_MAX_NOTIONAL     = 5'd14,
    REASON_DUPLICATE_TOKEN  = 5'd15,
    REASON_OOT_FULL         = 5'd16,
    REASON_LEDGER_SATURATED = 5'd17,
    REASON_LONG_LIMIT       = 5'd18,
    REASON_SHORT_LIMIT      = 5'd19,
    REASON_ACCOUNT_RATE     = 5'd20,
    REASON_GLOBAL_RATE      = 5'd21
  } reason_e;
  localparam int unsigned REASON_COUNT = 22;
  // Codes up to this one are known before the merge and take no commit slot
  localparam reason_e REASON_LAST_EARLY = REASON_ZERO_QUANTITY;

  // REPORT TYPES
  typedef enum logic [REPORT_TYPE_W-1:0] {
    REPORT_NONE    = 3'd0,
    REPORT_ACK     = 3'd1,
    REPORT_PARTIAL = 3'd2,
    REPORT_FILL    = 3'd3,
    REPORT_CANCEL  = 3'd4,
    REPORT_REJECT  = 3'd5
  } report_type_e;
  localparam int unsigned REPORT_TYPE_COUNT = 6;

  // STAGES, IN READY CYCLES AFTER THE FIRST BEAT
  localparam int unsigned STAGE_OOT_READ = 4;
  localparam int unsigned STAGE_LEDGER_READ = 5;
  localparam int unsigned STAGE_COMMIT = 7;
  localparam int unsigned STAGE_OUTPUT = 12;
  localparam int unsigned OOT_FORWARD_DEPTH = STAGE_COMMIT - STAGE_OOT_READ + 1;
  localparam int unsigned LEDGER_FORWARD_DEPTH = STAGE_COMMIT - STAGE_LEDGER_READ + 1;
  localparam int unsigned REPORT_QUEUE_DEPTH = 3;

  // PIPELINE RECORDS
  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic [DATA_W-1:0] data;
  } beat_t;

  typedef enum logic [1:0] {
    EVENT_NONE   = 2'd0,
    EVENT_ORDER  = 2'd1,
    EVENT_REPORT = 2'd2
  } event_kind_e;

  // One slot of the commit sequence. quantity is the fill for a report.
  typedef struct packed {
    event_kind_e                   kind;
    report_type_e                  report_type;
    logic                          sell;
    logic [ACCOUNT_FIELD_W-1:0]    account;
    logic [INSTRUMENT_FIELD_W-1:0] instrument;
    logic [TOKEN_W-1:0]            token;
    logic [QUANTITY_W-1:0]         quantity;
  } event_t;

  // Ledger key and side of a report, taken from its open-order entry
  typedef struct packed {
    logic                          sell;
    logic [ACCOUNT_FIELD_W-1:0]    account;
    logic [INSTRUMENT_FIELD_W-1:0] instrument;
  } report_key_t;

  // TABLE RECORDS
  typedef struct packed {
    logic [LEDGER_W-1:0]   short_limit;
    logic [LEDGER_W-1:0]   long_limit;
    logic [PRICE_W-1:0]    collar_band;
    logic [QUANTITY_W-1:0] max_quantity;
  } inst_limit_t;
  localparam int unsigned INST_LIMIT_W = $bits(inst_limit_t);

  typedef struct packed {
    logic [BUCKET_W-1:0]   bucket_refill;
    logic [BUCKET_W-1:0]   bucket_depth;
    logic [NOTIONAL_W-1:0] max_notional;
  } acct_limit_t;
  localparam int unsigned ACCT_LIMIT_W = $bits(acct_limit_t);

  typedef struct packed {
    logic                      halt;
    logic                      valid;
    logic signed [PRICE_W-1:0] price;
  } reference_t;
  localparam int unsigned REFERENCE_W = $bits(reference_t);

  typedef struct packed {
    logic                       saturated;
    logic signed [LEDGER_W-1:0] position;
    logic [LEDGER_W-1:0]        open_buy;
    logic [LEDGER_W-1:0]        open_sell;
  } ledger_entry_t;
  localparam int unsigned LEDGER_ENTRY_W = $bits(ledger_entry_t);

  // One open-order way as software reads it
  typedef struct packed {
    logic                          valid;
    logic                          acked;
    logic                          sell;
    logic [ACCOUNT_FIELD_W-1:0]    account;
    logic [INSTRUMENT_FIELD_W-1:0] instrument;
    logic [TOKEN_W-1:0]            token;
    logic [QUANTITY_W-1:0]         leaves;
    logic [QUANTITY_W-1:0]         filled;
  } oot_way_view_t;

  // CSR MAP, BYTE ADDRESSES
  localparam logic [CSR_ADDR_W-1:0] CSR_ID = 12'h000;
  localparam logic [CSR_ADDR_W-1:0] CSR_CONFIG = 12'h004;
  localparam logic [CSR_ADDR_W-1:0] CSR_STATUS = 12'h008;
  localparam logic [CSR_ADDR_W-1:0] CSR_CONTROL = 12'h00C;
  localparam logic [CSR_ADDR_W-1:0] CSR_ACCOUNT_KILL_LO = 12'h010;
  localparam logic [CSR_ADDR_W-1:0] CSR_ACCOUNT_KILL_HI = 12'h014;
  localparam logic [CSR_ADDR_W-1:0] CSR_WINDOW_LENGTH = 12'h018;
  localparam logic [CSR_ADDR_W-1:0] CSR_GLOBAL_RATE = 12'h01C;
  localparam logic [CSR_ADDR_W-1:0] CSR_COMMIT = 12'h020;
  localparam logic [CSR_ADDR_W-1:0] CSR_COUNTER_CLEAR = 12'h024;
  localparam logic [CSR_ADDR_W-1:0] CSR_TIME_LO = 12'h030;
  localparam logic [CSR_ADDR_W-1:0] CSR_TIME_HI = 12'h034;
  localparam logic [CSR_ADDR_W-1:0] CSR_WINDOW_LO = 12'h038;
  localparam logic [CSR_ADDR_W-1:0] CSR_WINDOW_HI = 12'h03C;
  localparam logic [CSR_ADDR_W-1:0] CSR_INST_DATA0 = 12'h040;
  localparam int unsigned INST_DATA_WORDS = 6;
  localparam logic [CSR_ADDR_W-1:0] CSR_INST_WRITE = 12'h058;
  localparam logic [CSR_ADDR_W-1:0] CSR_ACCT_DATA0 = 12'h060;
  localparam int unsigned ACCT_DATA_WORDS = 3;
  localparam logic [CSR_ADDR_W-1:0] CSR_ACCT_WRITE = 12'h06C;
  localparam logic [CSR_ADDR_W-1:0] CSR_REF_PRICE = 12'h070;
  localparam logic [CSR_ADDR_W-1:0] CSR_REF_FLAGS = 12'h074;
  localparam logic [CSR_ADDR_W-1:0] CSR_REF_WRITE = 12'h078;
  localparam logic [CSR_ADDR_W-1:0] CSR_LEDGER_KEY = 12'h080;
  localparam logic [CSR_ADDR_W-1:0] CSR_LEDGER_READ = 12'h084;
  localparam logic [CSR_ADDR_W-1:0] CSR_LEDGER_WRITE = 12'h088;
  localparam logic [CSR_ADDR_W-1:0] CSR_DEBUG_STATUS = 12'h08C;
  localparam logic [CSR_ADDR_W-1:0] CSR_LEDGER_DATA0 = 12'h090;
  localparam int unsigned LEDGER_DATA_WORDS = 6;
  localparam logic [CSR_ADDR_W-1:0] CSR_OOT_SET = 12'h0B0;
  localparam logic [CSR_ADDR_W-1:0] CSR_OOT_READ = 12'h0B4;
  localparam logic [CSR_ADDR_W-1:0] CSR_OOT_DATA0 = 12'h100;
  localparam int unsigned OOT_WAY_WORDS = 4;
  localparam logic [CSR_ADDR_W-1:0] CSR_REJECTED0 = 12'h200;
  localparam logic [CSR_ADDR_W-1:0] CSR_REPORTS0 = 12'h280;
  localparam logic [CSR_ADDR_W-1:0] CSR_UNKNOWN_TOKEN = 12'h2A0;

  localparam logic [CSR_DATA_W-1:0] BLOCK_ID = 32'h5052_4711;
  localparam logic [CSR_DATA_W-1:0] WINDOW_LENGTH_RESET = 32'd36000;

  // STATUS BITS
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_COMMIT_BUSY = 1;
  localparam int unsigned STATUS_ACTIVE_BANK = 2;
  localparam int unsigned STATUS_KILL_ACTIVE = 3;
  localparam int unsigned STATUS_SATURATION_SEEN = 4;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

endpackage
