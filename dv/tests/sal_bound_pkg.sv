// ============================================================================
// sal_bound_pkg.sv : progress bound terms and formulas
// ============================================================================

package sal_bound_pkg;
  import sal_pkg::*;
  import sal_tb_pkg::*;

  // ==========================================================================
  // Hammer conditions
  // ==========================================================================

  // Terms keep the notation of the Salado-HN Interface Specification,
  // sections 6.2 to 6.4. Every bound runs from the first VALID of a request
  // to the handshake of its response.

  localparam int HAMMER_LINES          = 8;     // K
  localparam int HAMMER_MEMORY_LINES   = 10;    // K_M
  localparam int HAMMER_SNOOP_LATENCY  = 32;    // L_S, AC to CR and last CD beat
  localparam int HAMMER_MEMORY_LATENCY = 32;    // L_M
  localparam int HAMMER_OUTSTANDING    = 8;     // O
  localparam int HAMMER_ACK_DELAY      = 4;     // L_A
  localparam int HAMMER_COMPLETE_DELAY = 32;    // L_D, SNP_DVM_SYNC CR to DVM Complete
  localparam int HAMMER_LIMIT          = 2000;  // requirement, from the first VALID

  localparam int IO_LINE_LIMIT = 1;
  localparam int DVM_SLOTS     = 4;

  // ==========================================================================
  // Fixed terms
  // ==========================================================================

  localparam int NUM_WRITERS = NUM_PORTS + NUM_CLUSTERS + 2;
  localparam int NUM_READERS = NUM_PORTS + 2;

  localparam int WRITE_BANK_WAIT   = NUM_WRITERS;                                  // b_W
  localparam int READ_BANK_WAIT    = NUM_READERS - 1;                              // b_R
  localparam int PREDECESSORS      = (NUM_CLUSTERS - 1) + NUM_IO_PORTS * IO_LINE_LIMIT;  // N
  localparam int ADMISSION_WAIT    = 3 + (NUM_PORTS - 1) + NUM_IO_PORTS;           // t_A
  localparam int W_JOB_WAIT        = BEATS_PER_LINE + WRITE_BANK_WAIT;             // t_W
  localparam int REGISTER_WAIT     = 2 * ADMISSION_WAIT + W_JOB_WAIT;              // W
  localparam int LINE_WRITE        = BEATS_PER_LINE * WRITE_BANK_WAIT;             // t_K
  localparam int W_BEATS_WAIT      = 4 * (BEATS_PER_LINE + WRITE_BANK_WAIT);       // t_D
  localparam int MBD_ARRIVAL       = ADMISSION_WAIT + (NUM_PORTS - 1);             // t_B
  localparam int MBD_REGISTER_WAIT = 2 * MBD_ARRIVAL + W_JOB_WAIT;                 // W_B
  localparam int MBD_ANSWER        = 8;                                            // t_X

  // A second Sync handshaken in the t_B - 2 cycles before the end of the
  // previous one may be accepted or refused (section 4.8)
  localparam int SYNC_WINDOW = MBD_ARRIVAL - 2;

  // ==========================================================================
  // Variable terms
  // ==========================================================================

  typedef struct {
    int lines;           // K
    int memory_lines;    // K_M
    int snoop_latency;   // L_S
    int memory_latency;  // L_M, read or write
    int outstanding;     // O
    int ack_delay;       // L_A
    int complete_delay;  // L_D
    bit dvm_traffic;
  } terms_t;

  function automatic terms_t hammer_terms(bit dvm_traffic = 1'b0);
    terms_t terms;
    terms.lines          = HAMMER_LINES;
    terms.memory_lines   = HAMMER_MEMORY_LINES;
    terms.snoop_latency  = HAMMER_SNOOP_LATENCY;
    terms.memory_latency = HAMMER_MEMORY_LATENCY;
    terms.outstanding    = HAMMER_OUTSTANDING;
    terms.ack_delay      = HAMMER_ACK_DELAY;
    terms.complete_delay = HAMMER_COMPLETE_DELAY;
    terms.dvm_traffic    = dvm_traffic;
    return terms;
  endfunction

  // Hammer terms with other line counts and port depth, no DVM traffic
  function automatic terms_t line_terms(int lines, int memory_lines, int outstanding);
    terms_t terms = hammer_terms();
    terms.lines        = lines;
    terms.memory_lines = memory_lines;
    terms.outstanding  = outstanding;
    return terms;
  endfunction

  function automatic int larger(int first, int second);
    return first > second ? first : second;
  endfunction

  // t_L
  function automatic int filter_op(terms_t terms);
    return 3 + 2 * (terms.lines - 1);
  endfunction

  // t_S
  function automatic int snoop_round(terms_t terms);
    return (terms.lines - 1) + 2 + terms.snoop_latency;
  endfunction

  // t_Q
  function automatic int slot_wait(terms_t terms);
    return terms.memory_latency + BEATS_PER_LINE + READ_BANK_WAIT + 1;
  endfunction

  // t_M
  function automatic int memory_access(terms_t terms);
    return (BEATS_PER_LINE + READ_BANK_WAIT) * (terms.memory_lines - 1) + 7 + READ_BANK_WAIT +
        terms.memory_latency;
  endfunction

  // Hold of a response whose last snoop or memory beat comes after the given time
  function automatic int data_hold(int wait_for_data);
    return wait_for_data + LINE_WRITE + BEATS_PER_LINE * READ_BANK_WAIT;
  endfunction

  // t_C, raised by DVM_SLOTS + L_S with DVM traffic
  function automatic int collation_hold(terms_t terms);
    int hold = data_hold(larger(snoop_round(terms), terms.memory_latency));
    if (terms.dvm_traffic) hold += DVM_SLOTS + terms.snoop_latency;
    return hold;
  endfunction

  // t_O for the given number of ready responses
  function automatic int responses_ahead(int count);
    return count * (BEATS_PER_LINE + READ_BANK_WAIT);
  endfunction

  // S, and S_D = S + 3 x (DVM_SLOTS + L_S) + 7 with DVM traffic
  function automatic int line_hold(terms_t terms);
    terms_t plain = terms;
    int     hold;
    plain.dvm_traffic = 1'b0;
    hold = filter_op(plain) + larger(2 * snoop_round(plain), plain.memory_latency) + LINE_WRITE +
        slot_wait(plain) + memory_access(plain) + collation_hold(plain) +
        responses_ahead(plain.outstanding) + plain.ack_delay;
    if (terms.dvm_traffic) hold += 3 * (DVM_SLOTS + terms.snoop_latency) + 7;
    return hold;
  endfunction

  // ==========================================================================
  // Line request bounds
  // ==========================================================================

  // T_E(m), from entering the address register
  function automatic int entered_line_bound(terms_t terms, int held_behind);
    int line_rounds = (PREDECESSORS + 1) * line_hold(terms);
    return ADMISSION_WAIT + slot_wait(terms) + held_behind * (ADMISSION_WAIT + line_rounds) +
        line_rounds;
  endfunction

  // T(m) = W + T_E(m)
  function automatic int line_bound(terms_t terms, int held_behind);
    return REGISTER_WAIT + entered_line_bound(terms, held_behind);
  endfunction

  // ==========================================================================
  // Barrier and DVM bounds
  // ==========================================================================

  // T_MB, with the largest bound of the earlier requests of the port from
  // their address register (T_E(m), or 0 with none)
  function automatic int memory_barrier_bound(int earlier);
    return MBD_REGISTER_WAIT + earlier + MBD_ANSWER;
  endfunction

  // T_SB = T_MB + t_Q + t_M
  function automatic int sync_barrier_bound(terms_t terms, int earlier);
    return memory_barrier_bound(earlier) + slot_wait(terms) + memory_access(terms);
  endfunction

  // t_V
  function automatic int dvm_round(terms_t terms);
    return 2 * terms.snoop_latency + 8;
  endfunction

  // t_J = (ceil(3 x NUM_CLUSTERS / DVM_SLOTS) - 1) x t_V
  function automatic int dvm_job_wait(terms_t terms);
    return ((3 * NUM_CLUSTERS + DVM_SLOTS - 1) / DVM_SLOTS - 1) * dvm_round(terms);
  endfunction

  // t_R = t_O + t_C + 5, with t_C raised for DVM traffic in every case
  function automatic int response_wait(terms_t terms);
    terms_t loaded = terms;
    loaded.dvm_traffic = 1'b1;
    return responses_ahead(terms.outstanding) + collation_hold(loaded) + 5;
  endfunction

  // t_DVM = t_J + t_V + t_X + t_R
  function automatic int dvm_time(terms_t terms);
    return dvm_job_wait(terms) + dvm_round(terms) + MBD_ANSWER + response_wait(terms);
  endfunction

  // T_DM, and the Sync to its R beat, with j messages of the cluster
  // outstanding at the first VALID (D = j x t_DVM)
  function automatic int dvm_message_bound(terms_t terms, int ahead);
    return 3 * MBD_ARRIVAL + ahead * dvm_time(terms) + dvm_time(terms);
  endfunction

  // T_SC, Sync to the CR of its SNP_DVM_COMPLETE
  function automatic int sync_complete_bound(terms_t terms, int ahead, int target_ahead);
    return 2 * (3 * MBD_ARRIVAL + dvm_job_wait(terms) + dvm_round(terms)) +
        terms.complete_delay + (ahead + target_ahead) * dvm_time(terms);
  endfunction

  // A Sync ends at the later of its R handshake and the CR of its
  // SNP_DVM_COMPLETE
  function automatic int sync_bound(terms_t terms);
    return larger(dvm_message_bound(terms, 0), sync_complete_bound(terms, 0, 0));
  endfunction

  // T_DC
  function automatic int dvm_complete_bound(terms_t terms, int ahead);
    return 3 * MBD_ARRIVAL + ahead * dvm_time(terms) + MBD_ANSWER + response_wait(terms);
  endfunction

  // ==========================================================================
  // Tables 27 and 28
  // ==========================================================================

  localparam int TABLE_S           = 576;
  localparam int TABLE_S_DVM       = 691;
  localparam int TABLE_T[3]        = '{4130, 8174, 12218};
  localparam int TABLE_T_RUN       = 32438;  // T(7)
  localparam int TABLE_T_DVM       = 4935;
  localparam int TABLE_T_MB[2]     = '{4150, 4955};
  localparam int TABLE_T_SB[2]     = '{4350, 5155};
  localparam int TABLE_DVM_TIME    = 486;
  localparam int TABLE_T_DM        = 540;
  localparam int TABLE_T_SC        = 572;
  localparam int TABLE_T_DC        = 324;

  function automatic void expect_value(string what, int computed, int table_value);
    if (computed != table_value)
      tb_fail($sformatf("the bound formulas give %s = %0d, Table 27 or 28 gives %0d", what,
                        computed, table_value));
  endfunction

  // The formulas must reproduce the tables before any test relies on them
  function automatic void check_tables();
    terms_t plain = hammer_terms();
    terms_t loaded = hammer_terms(1'b1);

    expect_value("t_A", ADMISSION_WAIT, 12);
    expect_value("b_W", WRITE_BANK_WAIT, 13);
    expect_value("b_R", READ_BANK_WAIT, 8);
    expect_value("t_W", W_JOB_WAIT, 17);
    expect_value("W", REGISTER_WAIT, 41);
    expect_value("t_L", filter_op(plain), 17);
    expect_value("t_S", snoop_round(plain), 41);
    expect_value("t_K", LINE_WRITE, 52);
    expect_value("t_Q", slot_wait(plain), 45);
    expect_value("t_M", memory_access(plain), 155);
    expect_value("t_C", collation_hold(plain), 125);
    expect_value("t_O", responses_ahead(HAMMER_OUTSTANDING), 96);
    expect_value("t_D", W_BEATS_WAIT, 68);
    expect_value("t_B", MBD_ARRIVAL, 18);
    expect_value("W_B", MBD_REGISTER_WAIT, 53);
    expect_value("S", line_hold(plain), TABLE_S);
    expect_value("S_D", line_hold(loaded), TABLE_S_DVM);
    expect_value("t_R", response_wait(loaded), 262);
    expect_value("t_V", dvm_round(loaded), 72);
    expect_value("t_J", dvm_job_wait(loaded), 144);
    expect_value("t_DVM", dvm_time(loaded), TABLE_DVM_TIME);
    for (int held_behind = 0; held_behind < 3; held_behind++)
      expect_value($sformatf("T(%0d)", held_behind), line_bound(plain, held_behind),
                   TABLE_T[held_behind]);
    expect_value("T(7)", line_bound(plain, 7), TABLE_T_RUN);
    expect_value("T(0) with S_D", line_bound(loaded, 0), TABLE_T_DVM);
    expect_value("T_MB(0)", memory_barrier_bound(entered_line_bound(plain, 0)), TABLE_T_MB[0]);
    expect_value("T_MB(0) with S_D", memory_barrier_bound(entered_line_bound(loaded, 0)),
                 TABLE_T_MB[1]);
    expect_value("T_SB(0)", sync_barrier_bound(plain, entered_line_bound(plain, 0)),
                 TABLE_T_SB[0]);
    expect_value("T_SB(0) with S_D", sync_barrier_bound(loaded, entered_line_bound(loaded, 0)),
                 TABLE_T_SB[1]);
    expect_value("T_DM", dvm_message_bound(loaded, 0), TABLE_T_DM);
    expect_value("T_SC", sync_complete_bound(loaded, 0, 0), TABLE_T_SC);
    expect_value("T_DC", dvm_complete_bound(loaded, 0), TABLE_T_DC);
  endfunction

endpackage
