// Common types, log and helpers

// A beat_t holds one module slot: a 256-byte flit image or four 68B lanes. A wide_t holds
// one raw or flit port beat of every module, module m on bits 2048m and up.
localparam int SLOT_BITS  = 2048;
localparam int SLOT_LANES = 4;
localparam int DATA_W     = SLOT_BITS * MODULES;
localparam int LANES      = SLOT_LANES * MODULES;
localparam int BEAT_BYTES = 256 * MODULES;

typedef bit [SLOT_BITS-1:0] beat_t;
typedef bit [DATA_W-1:0]    wide_t;
typedef bit [LANES-1:0]     lanes_t;
typedef bit [63:0]          sbmsg_t;
typedef bit [24:0]          capword_t;

typedef struct packed {
  bit [2:0] credit;
  bit       nak;
  bit [7:0] num;
  bit       numkind;
  bit       stack_id;
  bit [1:0] typ;
} hdr_t;

import "DPI-C" function int unsigned tb_crc32(input bit [2047:0] vec, input int offset, input int len);
import "DPI-C" function int unsigned tb_crc16(input bit [2047:0] vec, input int offset, input int len);

localparam int SIDE_A = 0;
localparam int SIDE_B = 1;

class tb_log;
  static int    cyc;
  static int    errors;
  static int    max_errors = 25;
  static bit    quiet;
  static string expect_who;     // testbench self-test: errors of this checker are expected
  static int    expected_hits;

  static function void error(string who, string msg);
    if (expect_who != "" && who.substr(0, expect_who.len() - 1) == expect_who) begin
      expected_hits++;
      if (expected_hits <= 3) $display("[%0d] expected error %s: %s", cyc, who, msg);
      return;
    end
    errors++;
    if (errors <= max_errors) $display("[%0d] ERROR %s: %s", cyc, who, msg);
    if (errors == max_errors) $display("[%0d] error limit reached, further errors are counted only", cyc);
  endfunction

  static function void info(string who, string msg);
    if (!quiet) $display("[%0d] %s: %s", cyc, who, msg);
  endfunction

  static function void note(string who, string msg);
    $display("[%0d] %s: %s", cyc, who, msg);
  endfunction
endclass

function automatic string side_name(int side);
  return (side == SIDE_A) ? "A" : "B";
endfunction

function automatic string fmt_name(bit [2:0] fmt);
  case (fmt)
    `LK_FMT_RAW:      return "RAW";
    `LK_FMT_STD:      return "STD";
    `LK_FMT_LAT:      return "LAT";
    `LK_FMT_LATSPARE: return "LATSPARE";
    `LK_FMT_68B:      return "68B";
    default:          return "BADFMT";
  endcase
endfunction

function automatic string state_name(bit [3:0] st);
  case (st)
    `LK_ST_RESET:        return "RESET";
    `LK_ST_ACTIVE:       return "ACTIVE";
    `LK_ST_ACTIVE_PMNAK: return "ACTIVE_PMNAK";
    `LK_ST_L1:           return "L1";
    `LK_ST_L2:           return "L2";
    `LK_ST_LINKRESET:    return "LINKRESET";
    `LK_ST_LINKERROR:    return "LINKERROR";
    `LK_ST_RETRAIN:      return "RETRAIN";
    `LK_ST_DISABLED:     return "DISABLED";
    default:             return $sformatf("ST%0h", st);
  endcase
endfunction

function automatic bit [7:0] get_byte(beat_t beat, int idx);
  return beat[idx*8+:8];
endfunction

// Fill a beat with random bytes
function automatic beat_t random_beat();
  beat_t beat;
  for (int w = 0; w < 64; w++) beat[w*32+:32] = $urandom();
  return beat;
endfunction

// One module slot of a wide beat
function automatic beat_t slot_of(wide_t beat, int m);
  return beat[m*SLOT_BITS+:SLOT_BITS];
endfunction

// Encode and decode a sideband message with even parity
function automatic sbmsg_t sb_encode(bit [5:0] opc, bit stack_id, bit [55:0] payload);
  sbmsg_t msg;
  msg = '0;
  msg[`LK_SB_OPC] = opc;
  msg[`LK_SB_STACK] = stack_id;
  msg[`LK_SB_PAYLOAD] = payload;
  msg[`LK_SB_PARITY] = ^msg[62:0];
  return msg;
endfunction

function automatic bit sb_opc_known(bit [5:0] opc);
  return opc inside {`LK_OPC_ADV_CAP, `LK_OPC_FIN_CAP, `LK_OPC_ADV_STALL, `LK_OPC_FIN_STALL,
                     `LK_OPC_CAP_RESTART, `LK_OPC_LM_REQ, `LK_OPC_LM_RSP, `LK_OPC_LM_PMNAK,
                     `LK_OPC_PAR_REQ, `LK_OPC_PAR_ACK, `LK_OPC_PAR_NAK};
endfunction

function automatic string opc_name(bit [5:0] opc);
  case (opc)
    `LK_OPC_ADV_CAP:   return "ADV_CAP";
    `LK_OPC_FIN_CAP:   return "FIN_CAP";
    `LK_OPC_ADV_STALL: return "ADV_STALL";
    `LK_OPC_FIN_STALL: return "FIN_STALL";
    `LK_OPC_CAP_RESTART: return "CAP_RESTART";
    `LK_OPC_LM_REQ:    return "LM_REQ";
    `LK_OPC_LM_RSP:    return "LM_RSP";
    `LK_OPC_LM_PMNAK:  return "LM_PMNAK";
    `LK_OPC_PAR_REQ:   return "PAR_REQ";
    `LK_OPC_PAR_ACK:   return "PAR_ACK";
    `LK_OPC_PAR_NAK:   return "PAR_NAK";
    default:           return $sformatf("OPC%02h", opc);
  endcase
endfunction

// CRC fields as they are placed in the stream
function automatic bit [31:0] crc32_field(beat_t beat, int offset);
  return beat[offset*8+:32];
endfunction

function automatic bit [15:0] crc16_field(beat_t beat, int offset);
  return {beat[offset*8+:8], beat[(offset+1)*8+:8]};
endfunction

function automatic beat_t put_crc32(beat_t beat, int cover_from, int cover_len, int at);
  beat_t out;
  out = beat;
  out[at*8+:32] = tb_crc32(beat, cover_from, cover_len);
  return out;
endfunction

// Negotiated configuration as the model predicts it
class tb_link_cfg;
  bit        valid;
  bit        fail;
  bit [2:0]  fmt;
  bit        retry;
  bit [1:0]  mux;
  bit [1:0]  stack_en;
  capword_t  word_dp;
  capword_t  word_up;

  function string show();
    if (!valid) return "none";
    if (fail) return "failure";
    return $sformatf("fmt %s retry %0d mux %0d stacks %b", fmt_name(fmt), retry, mux, stack_en);
  endfunction
endclass
