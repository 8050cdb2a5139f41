# Registers of the hit places under the old front end's names
#
# The old front end keeps the f3 and f4 registers of its eight hit places in four wide vectors,
# hit k at bits k*W, where W is the width of one instance's register. Each vector is built here
# from the instances, so that eqy pairs every flop of both sides.

add -wire f3_column_reg 1152
connect -set f3_column_reg[143:0] \g_hit[0].u_hit.f3_column_reg
connect -set f3_column_reg[287:144] \g_hit[1].u_hit.f3_column_reg
connect -set f3_column_reg[431:288] \g_hit[2].u_hit.f3_column_reg
connect -set f3_column_reg[575:432] \g_hit[3].u_hit.f3_column_reg
connect -set f3_column_reg[719:576] \g_hit[4].u_hit.f3_column_reg
connect -set f3_column_reg[863:720] \g_hit[5].u_hit.f3_column_reg
connect -set f3_column_reg[1007:864] \g_hit[6].u_hit.f3_column_reg
connect -set f3_column_reg[1151:1008] \g_hit[7].u_hit.f3_column_reg

add -wire f3_coord_reg 1024
connect -set f3_coord_reg[127:0] \g_hit[0].u_hit.f3_coord_reg
connect -set f3_coord_reg[255:128] \g_hit[1].u_hit.f3_coord_reg
connect -set f3_coord_reg[383:256] \g_hit[2].u_hit.f3_coord_reg
connect -set f3_coord_reg[511:384] \g_hit[3].u_hit.f3_coord_reg
connect -set f3_coord_reg[639:512] \g_hit[4].u_hit.f3_coord_reg
connect -set f3_coord_reg[767:640] \g_hit[5].u_hit.f3_coord_reg
connect -set f3_coord_reg[895:768] \g_hit[6].u_hit.f3_coord_reg
connect -set f3_coord_reg[1023:896] \g_hit[7].u_hit.f3_coord_reg

add -wire f4_low_reg 1600
connect -set f4_low_reg[199:0] \g_hit[0].u_hit.f4_low_reg
connect -set f4_low_reg[399:200] \g_hit[1].u_hit.f4_low_reg
connect -set f4_low_reg[599:400] \g_hit[2].u_hit.f4_low_reg
connect -set f4_low_reg[799:600] \g_hit[3].u_hit.f4_low_reg
connect -set f4_low_reg[999:800] \g_hit[4].u_hit.f4_low_reg
connect -set f4_low_reg[1199:1000] \g_hit[5].u_hit.f4_low_reg
connect -set f4_low_reg[1399:1200] \g_hit[6].u_hit.f4_low_reg
connect -set f4_low_reg[1599:1400] \g_hit[7].u_hit.f4_low_reg

add -wire f4_high_reg 1600
connect -set f4_high_reg[199:0] \g_hit[0].u_hit.f4_high_reg
connect -set f4_high_reg[399:200] \g_hit[1].u_hit.f4_high_reg
connect -set f4_high_reg[599:400] \g_hit[2].u_hit.f4_high_reg
connect -set f4_high_reg[799:600] \g_hit[3].u_hit.f4_high_reg
connect -set f4_high_reg[999:800] \g_hit[4].u_hit.f4_high_reg
connect -set f4_high_reg[1199:1000] \g_hit[5].u_hit.f4_high_reg
connect -set f4_high_reg[1399:1200] \g_hit[6].u_hit.f4_high_reg
connect -set f4_high_reg[1599:1400] \g_hit[7].u_hit.f4_high_reg

# The instances' ports alias nets that both sides name at the top. Left public, they give eqy
# two gate names for one gold net, which it rejects.
rename -hide w:g_hit*
opt_clean
