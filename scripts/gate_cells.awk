# Platform cell models without timing or UDP tables

# Timing checks drive the delayed copies of the inputs, which we tie to the pins
/^module / { header = 1 }
/^[ \t]*\/\/ Function/ { header = 0 }

# Timing wires, gates and the specify block
/^[ \t]*\/\/ Timing/ { skip = 1; next }
skip && /^[ \t]*endspecify/ { skip = 0; next }
skip { next }

# UDP tables, used only by the sequential cells
/^primitive / { table = 1 }
table { if ($0 ~ /^endprimitive/) table = 0; next }

{ print }

header && /^[ \t]*wire[ \t]+delayed_/ {
  line = $0
  sub(/^[ \t]*wire[ \t]+/, "", line)
  sub(/[ \t]*;.*/, "", line)
  count = split(line, names, /[ \t]*,[ \t]*/)
  for (i = 1; i <= count; i++) {
    pin = names[i]
    sub(/^delayed_/, "", pin)
    printf "\tassign %s = %s;\n", names[i], pin
  }
}
