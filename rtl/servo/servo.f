rtl/servo/zt_servo_pkg.sv
rtl/servo/zt_servo_diff.sv
rtl/servo/zt_servo_delay.sv
rtl/servo/zt_servo_pi.sv
rtl/servo/zt_servo_regs.sv
rtl/servo/zt_servo.sv
