-F ../tb.f
