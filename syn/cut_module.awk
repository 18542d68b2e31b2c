# Cut one instance and the modules below it out of a hierarchical netlist
#
# Usage: awk -v scope='$abz_top.u_deflate.u_enc.u_pack' -f syn/cut_module.awk 1_2_yosys.v
# Yosys names a kept module after its instance path, so a module belongs to the instance when
# its name ends in the path or continues it with a space or a dot.

/^module / {
  name = $2
  keep = index(name, scope " ") || index(name, scope ".") ||
         substr(name, length(name) - length(scope) + 1) == scope
}

keep { print }

/^endmodule/ { keep = 0 }
