[tasks]
wide8

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
wide8:
read_slang --ignore-assertions --top chb_buf -GNUM_STREAMS=1 -GHAS_WIDE=1 -GDEPTH=8 -GBANKS=4 chb_pkg.sv chb_fifo.sv chb_ram_sp.sv chb_buf_ring.sv chb_buf.sv
proc
flatten
memory_map
cd chb_buf
rename g_ring[0].u_ring.g_bank[0].u_ram.g_array.mem_r[0] ram_0_0_0
rename g_ring[0].u_ring.g_bank[0].u_ram.g_array.mem_r[1] ram_0_0_1
rename g_ring[0].u_ring.g_bank[1].u_ram.g_array.mem_r[0] ram_0_1_0
rename g_ring[0].u_ring.g_bank[1].u_ram.g_array.mem_r[1] ram_0_1_1
rename g_ring[0].u_ring.g_bank[2].u_ram.g_array.mem_r[0] ram_0_2_0
rename g_ring[0].u_ring.g_bank[2].u_ram.g_array.mem_r[1] ram_0_2_1
rename g_ring[0].u_ring.g_bank[3].u_ram.g_array.mem_r[0] ram_0_3_0
rename g_ring[0].u_ring.g_bank[3].u_ram.g_array.mem_r[1] ram_0_3_1
rename g_wide.u_ring.g_bank[0].u_ram.g_array.mem_r[0] ram_2_0_0
rename g_wide.u_ring.g_bank[0].u_ram.g_array.mem_r[1] ram_2_0_1
rename g_wide.u_ring.g_bank[0].u_ram.g_array.mem_r[2] ram_2_0_2
rename g_wide.u_ring.g_bank[0].u_ram.g_array.mem_r[3] ram_2_0_3
rename g_wide.u_ring.g_bank[1].u_ram.g_array.mem_r[0] ram_2_1_0
rename g_wide.u_ring.g_bank[1].u_ram.g_array.mem_r[1] ram_2_1_1
rename g_wide.u_ring.g_bank[1].u_ram.g_array.mem_r[2] ram_2_1_2
rename g_wide.u_ring.g_bank[1].u_ram.g_array.mem_r[3] ram_2_1_3
rename g_wide.u_ring.g_bank[2].u_ram.g_array.mem_r[0] ram_2_2_0
rename g_wide.u_ring.g_bank[2].u_ram.g_array.mem_r[1] ram_2_2_1
rename g_wide.u_ring.g_bank[2].u_ram.g_array.mem_r[2] ram_2_2_2
rename g_wide.u_ring.g_bank[2].u_ram.g_array.mem_r[3] ram_2_2_3
rename g_wide.u_ring.g_bank[3].u_ram.g_array.mem_r[0] ram_2_3_0
rename g_wide.u_ring.g_bank[3].u_ram.g_array.mem_r[1] ram_2_3_1
rename g_wide.u_ring.g_bank[3].u_ram.g_array.mem_r[2] ram_2_3_2
rename g_wide.u_ring.g_bank[3].u_ram.g_array.mem_r[3] ram_2_3_3
rename u_stage.mem_r[0] stage_0
rename u_stage.mem_r[1] stage_1
rename u_stage.mem_r[2] stage_2
rename u_stage.mem_r[3] stage_3
rename u_stage.count_r stage_count_r
rename u_stage.rd_ptr_r stage_rd_ptr_r
rename u_stage.wr_ptr_r stage_wr_ptr_r
add -wire ram_words 3072
connect -set ram_words[127:0] ram_0_0_0
connect -set ram_words[255:128] ram_0_0_1
connect -set ram_words[383:256] ram_0_1_0
connect -set ram_words[511:384] ram_0_1_1
connect -set ram_words[639:512] ram_0_2_0
connect -set ram_words[767:640] ram_0_2_1
connect -set ram_words[895:768] ram_0_3_0
connect -set ram_words[1023:896] ram_0_3_1
connect -set ram_words[1151:1024] ram_2_0_0
connect -set ram_words[1279:1152] ram_2_0_1
connect -set ram_words[1407:1280] ram_2_0_2
connect -set ram_words[1535:1408] ram_2_0_3
connect -set ram_words[1663:1536] ram_2_1_0
connect -set ram_words[1791:1664] ram_2_1_1
connect -set ram_words[1919:1792] ram_2_1_2
connect -set ram_words[2047:1920] ram_2_1_3
connect -set ram_words[2175:2048] ram_2_2_0
connect -set ram_words[2303:2176] ram_2_2_1
connect -set ram_words[2431:2304] ram_2_2_2
connect -set ram_words[2559:2432] ram_2_2_3
connect -set ram_words[2687:2560] ram_2_3_0
connect -set ram_words[2815:2688] ram_2_3_1
connect -set ram_words[2943:2816] ram_2_3_2
connect -set ram_words[3071:2944] ram_2_3_3
add -wire stage_words 1712
connect -set stage_words[427:0] stage_0
connect -set stage_words[855:428] stage_1
connect -set stage_words[1283:856] stage_2
connect -set stage_words[1711:1284] stage_3
cd ..
expose chb_buf/w:write_count_r chb_buf/w:oldest_r chb_buf/w:filled_r chb_buf/w:stage_count_r
expose chb_buf/w:stage_rd_ptr_r chb_buf/w:stage_wr_ptr_r chb_buf/w:stage_words chb_buf/w:ram_words
read_slang -DCHB_FV_EXPOSED --top chb_buf_fv -GNUM_STREAMS=1 -GHAS_WIDE=1 -GDEPTH=8 -GBANKS=4 -GDATA_BITS=1 chb_pkg.sv chb_buf_fv.sv
--
[files]
rtl/chb_pkg.sv
rtl/common/chb_fifo.sv
rtl/common/chb_ram_sp.sv
rtl/chb_buf_ring.sv
rtl/chb_buf.sv
dv/formal/chb_buf_fv.sv
