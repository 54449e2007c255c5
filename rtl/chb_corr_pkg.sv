// Types shared by the correlator's sub-modules.
package chb_corr_pkg;
  import chb_pkg::*;

  localparam int PH_W = CYC_W + CARR_W;  // carrier cycles and fraction

  // Channel context as stored in the RAM
  typedef struct packed {
    logic                   active;
    logic [CARR_W-1:0]      carr_rate;
    logic [CODE_RATE_W-1:0] code_rate;
    logic [PH_W-1:0]        carr_phase;
    logic                   carr_carry;  // owed to the cycle count of carr_phase
    code_ph_t               code_phase;
    logic [CODE_INT_W-1:0]  code_len;
    logic [KCNT_W-1:0]      kcnt;
    logic [SEC_W-1:0]       sec_idx;
    logic [SEC_W-1:0]       sec_len_m1;
    logic [INT_LEN_W-1:0]   epoch_cnt;   // code epochs since the integration began
    logic [INT_LEN_W-1:0]   int_len;
    logic                   first;
    logic                   restarted;
    logic [SEQ_W-1:0]       seq;
    gen_t                   gen;
    stream_t                stream;
    acc_t [2*NUM_TAPS-1:0]  acc;
  } corr_ctx_t;

  // Counters of the count stage
  typedef struct packed {
    logic [KCNT_W-1:0]    kcnt;
    logic [SEC_W-1:0]     sec_idx;
    logic [SEC_W-1:0]     sec_len_m1;
    logic [INT_LEN_W-1:0] epoch_cnt;
    logic [INT_LEN_W-1:0] int_len;
    logic                 first;
    logic                 restarted;
    logic [SEQ_W-1:0]     seq;
    gen_t                 gen;
    stream_t              stream;
  } corr_count_t;

endpackage
