// ============================================================================
// evn_ddr_pkg.sv : device model rule names and limits
// ============================================================================

package evn_ddr_pkg;

  import evn_pkg::*;

  // ==========================================================================
  // Checked rules
  // ==========================================================================
  // The timing rules come first, in timing_e order, so a timing rule and its
  // timing register share one index.
  typedef enum int {
    RULE_TRCD          = 0,
    RULE_TRP           = 1,
    RULE_TRAS          = 2,
    RULE_TRC           = 3,
    RULE_TRTP          = 4,
    RULE_TWR           = 5,
    RULE_TRRD          = 6,
    RULE_TFAW          = 7,
    RULE_TCCD_S        = 8,
    RULE_TCCD_L        = 9,
    RULE_TWTR_S        = 10,
    RULE_TWTR_L        = 11,
    RULE_TRTW          = 12,
    RULE_TRFCAB        = 13,
    RULE_TRFCPB        = 14,
    RULE_TPBR2PBR      = 15,
    RULE_TRPAB         = 16,
    RULE_TXP           = 17,
    RULE_TXSR          = 18,
    RULE_TCKE          = 19,
    RULE_TSR           = 20,
    RULE_TMRW          = 21,
    RULE_ACT_OPEN      = 22,
    RULE_COLUMN_CLOSED = 23,
    RULE_PRE_CLOSED    = 24,
    RULE_REFPB_OPEN    = 25,
    RULE_REFAB_OPEN    = 26,
    RULE_SRE_OPEN      = 27,
    RULE_POWER_STATE   = 28,
    RULE_BANK_REFRESH  = 29,
    RULE_COLUMN_RATE   = 30,
    RULE_WRITE_DATA    = 31,
    RULE_BANK_ADDRESS  = 32,
    RULE_COMMAND_CODE  = 33,
    RULE_UNKNOWN       = 34,
    RULE_REFRESH_LAG   = 35
  } rule_e;

  localparam int RULE_COUNT = 36;

  // ==========================================================================
  // Refresh lag limits, in refreshes
  // ==========================================================================
  localparam int DEBT_LIMIT = 8;
  localparam int DEBT_FLOOR = -8;

  // ==========================================================================
  // Timing table reset values, in tCK
  // ==========================================================================
  localparam int TIMING_RESET[TIMING_COUNT] = '{
      15,  // tRCD
      15,  // tRP
      34,  // tRAS
      48,  // tRC
      6,  // tRTP
      28,  // tWR
      4,  // tRRD
      20,  // tFAW
      2,  // tCCD_S
      4,  // tCCD_L
      10,  // tWTR_S
      16,  // tWTR_L
      8,  // tRTW
      280,  // tRFCab
      140,  // tRFCpb
      72,  // tpbR2pbR
      17,  // tRPab
      6,  // tXP
      288,  // tXSR
      6,  // tCKE
      12,  // tSR
      8,  // tMRW
      3120  // tREFI
  };

  // ==========================================================================
  // Rule names for messages
  // ==========================================================================
  function automatic string rule_name(rule_e rule);
    case (rule)
      RULE_TRCD:          return "tRCD";
      RULE_TRP:           return "tRP";
      RULE_TRAS:          return "tRAS";
      RULE_TRC:           return "tRC";
      RULE_TRTP:          return "tRTP";
      RULE_TWR:           return "tWR";
      RULE_TRRD:          return "tRRD";
      RULE_TFAW:          return "tFAW";
      RULE_TCCD_S:        return "tCCD_S";
      RULE_TCCD_L:        return "tCCD_L";
      RULE_TWTR_S:        return "tWTR_S";
      RULE_TWTR_L:        return "tWTR_L";
      RULE_TRTW:          return "tRTW";
      RULE_TRFCAB:        return "tRFCab";
      RULE_TRFCPB:        return "tRFCpb";
      RULE_TPBR2PBR:      return "tpbR2pbR";
      RULE_TRPAB:         return "tRPab";
      RULE_TXP:           return "tXP";
      RULE_TXSR:          return "tXSR";
      RULE_TCKE:          return "tCKE";
      RULE_TSR:           return "tSR";
      RULE_TMRW:          return "tMRW";
      RULE_ACT_OPEN:      return "ACT to an open bank";
      RULE_COLUMN_CLOSED: return "RD or WR to a closed bank";
      RULE_PRE_CLOSED:    return "PRE to a closed bank";
      RULE_REFPB_OPEN:    return "REFPB to an open bank";
      RULE_REFAB_OPEN:    return "REFAB with a bank open";
      RULE_SRE_OPEN:      return "SRE with a bank open";
      RULE_POWER_STATE:   return "power-down or self-refresh command order";
      RULE_BANK_REFRESH:  return "command to a bank in refresh";
      RULE_COLUMN_RATE:   return "one RD or WR per engine cycle";
      RULE_WRITE_DATA:    return "write data one cycle after its WR";
      RULE_BANK_ADDRESS:  return "bank address within the build";
      RULE_COMMAND_CODE:  return "defined command code";
      RULE_UNKNOWN:       return "known command and data valid";
      RULE_REFRESH_LAG:   return "refresh deadline";
      default:            return "unnamed rule";
    endcase
  endfunction

endpackage
