// Concurrent twins of the gate proof's properties for the classical pipeline

bind rqc_classical rqc_gate_group_chk #(
    .WIDTH(32),
    .WORDS(31)
) u_regfile_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (regfile_en),
    .gclk     (regfile_clk),
    .request  (wb_writes || rst),
    .words    (u_regfile.regs_reg)
);

bind rqc_classical rqc_gate_group_chk #(
    .WIDTH(32),
    .WORDS(4)
) u_loop_gate_twin (
    .clk      (clk),
    .rst_n    (rst_n),
    .test_mode(test_mode),
    .en       (loop_en),
    .gclk     (loop_clk),
    .request  (loop_write || rst),
    .words    (u_loop_counters.count_reg)
);

// A stall reloads ex_a and ex_b, which matters only where the value changes
bind rqc_classical rqc_gate_group_chk #(
    .WIDTH(173)
) u_ex_gate_twin (
    .clk(clk),
    .rst_n(rst_n),
    .test_mode(test_mode),
    .en(ex_en),
    .gclk(ex_clk),
    .request(id_advance || (ex_hold && (op_a != ex_a_reg || op_b != ex_b_reg))),
    .words(
    '{
        {
          ex_pc_reg,
          ex_target_reg,
          ex_a_reg,
          ex_b_reg,
          ex_imm_reg,
          ex_rs1_reg,
          ex_rs2_reg,
          ex_rd_reg,
          ex_alu_op_reg,
          ex_fmr_qubit_reg,
          ex_cond_reg,
          ex_qi_kind_reg,
          ex_loop_index_reg,
          ex_qi_source_reg,
          ex_result_sel_reg,
          ex_b_is_imm_reg,
          ex_branch_reg,
          ex_fmr_reg,
          ex_halt_reg,
          ex_illegal_reg,
          ex_jal_reg,
          ex_jalr_reg,
          ex_load_reg,
          ex_loop_reg,
          ex_lset_reg,
          ex_lsetr_reg,
          ex_quantum_reg,
          ex_store_reg,
          ex_we_reg
        }
    }
    )
);

bind rqc_classical rqc_gate_group_chk #(
    .WIDTH(154)
) u_late_gate_twin (
    .clk(clk),
    .rst_n(rst_n),
    .test_mode(test_mode),
    .en(late_en),
    .gclk(late_clk),
    .request(ex_commit || mem_valid_reg),
    .words(
    '{
        {
          mem_rd_reg,
          mem_result_reg,
          mem_load_reg,
          mem_store_reg,
          mem_addr_reg,
          mem_wdata_reg,
          wb_rd_reg,
          wb_result_reg,
          wb_load_reg,
          m_qi_kind_reg,
          m_qi_data_reg
        }
    }
    )
);
