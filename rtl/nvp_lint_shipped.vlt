`verilator_config
// The PDK's SRAM models are used as delivered. They carry blocking
// assignments in clocked processes, unused nets and parameters, a truncated
// parameter value, files named after other modules and no final newline.
lint_off -rule BLKSEQ -file "*/sg13g2_sram/verilog/*"
lint_off -rule UNUSEDSIGNAL -file "*/sg13g2_sram/verilog/*"
lint_off -rule UNUSEDPARAM -file "*/sg13g2_sram/verilog/*"
lint_off -rule WIDTHTRUNC -file "*/sg13g2_sram/verilog/*"
lint_off -rule DECLFILENAME -file "*/sg13g2_sram/verilog/*"
lint_off -rule EOFNEWLINE -file "*/sg13g2_sram/verilog/*"
// The shipped build leaves out the assertions, so signals and parameters read
// only by them look unused. The simulation build is linted with the assertions
// in, and it still reports every signal and parameter that nothing reads.
lint_off -rule UNUSEDSIGNAL -file "*/nvp_*.sv"
lint_off -rule UNUSEDPARAM -file "*/nvp_*.sv"
