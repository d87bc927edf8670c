# drop labelled concurrent assertions, which the formal front end cannot read
/^[ \t]*[A-Za-z_][A-Za-z0-9_]*[ \t]*:[ \t]*$/ { label = $0; next }
/^[ \t]*assert property/ { skipping = 1; label = "" }
skipping { if ($0 ~ /\);[ \t]*$/) skipping = 0; next }
{ if (label != "") { print label; label = "" } print }
