`ifndef BZ_PATHS_SVH
`define BZ_PATHS_SVH

// golden sram, one 22-bit codeword per parameter address
`define BZ_GOLDEN_MEM dut.u_store.u_golden.mem

// golden sram of the decoder's store, indexed by the decoder-local address
`define BZ_DEC_GOLDEN_MEM dut.u_dec_store.u_golden.mem

// request ports of both golden srams (bz_ram_1p)
`define BZ_GOLDEN_RAM dut.u_store.u_golden
`define BZ_DEC_GOLDEN_RAM dut.u_dec_store.u_golden

// decoder, with its rebuilt rows, err and response
`define BZ_DECODER dut.u_decoder

// latency buffer quarter banks and metadata
`define BZ_BANK_MEM(q) dut.u_buffer.u_bank[q].u_ram.mem
`define BZ_META_MEM dut.u_buffer.u_meta.mem

// triplicated registers, copy k is <path>.g_copy[k].value_q
`define BZ_TMR_NUMBERS dut.u_timing.u_numbers
`define BZ_TMR_CFG dut.u_regfile.u_cfg
`define BZ_TMR_QUEUE dut.u_readout.u_accept_ctrl.u_queue
`define BZ_TMR_SWEEP dut.u_store.u_sweep.u_pointer

// score histogram, bank word b, w is `BZ_HIST.bank_q[b][w]
`define BZ_HIST dut.u_hist

// watchdog faults: the timing unit's lock and phase, the encoder's slot side-band, the
// serializer's state and link word and the derandomizer's copy control, each a bz_tmr_reg
`define BZ_WD_GRID dut.u_timing.u_grid
`define BZ_WD_SIDEBAND dut.u_encoder.u_records
`define BZ_WD_SERIAL dut.u_readout.u_serializer.u_serial
`define BZ_WD_LINK dut.u_readout.u_serializer.u_link
`define BZ_WD_DERAND dut.u_readout.u_derand.u_copy

`endif
