rtl/array/sqb_popcount.sv
rtl/array/sqb_array.sv
