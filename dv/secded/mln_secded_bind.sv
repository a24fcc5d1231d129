// ============================================================================
// mln_secded_bind.sv : binds the SECDED checker into the harness
// ============================================================================

bind mln_secded_harness mln_secded_checker u_checker (
    .clk_i         (clk_i),
    .data_i        (data_i),
    .flip_count_i  (flip_count_i),
    .flip_first_i  (flip_first_i),
    .flip_second_i (flip_second_i),
    .code_i        (code),
    .received_i    (received),
    .dec_data_i    (data_o),
    .dec_syndrome_i(syndrome),
    .dec_single_i  (single_error_o),
    .dec_double_i  (double_error_o),
    .raw_code_i    (raw_code_i),
    .raw_data_i    (raw_data),
    .raw_syndrome_i(raw_syndrome),
    .raw_single_i  (raw_single_error_o),
    .raw_double_i  (raw_double_error_o),
    .tag_i         (tag_i),
    .parity_i      (parity_o),
    .entry_i       (entry_i),
    .entry_error_i (entry_error_o)
);
